// Next-hop resolve and result queue checker

module gr_nhop_chk
  import gr_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst,
    input logic    [LANES-1:0]                                   in_valid,
    input lookup_t [LANES-1:0]                                   in_token,
    input logic    [LANES-1:0]                                   release_valid,
    input logic    [LANES-1:0][                     EPOCH_W-1:0] release_epoch,
    input logic    [LANES-1:0]                                   res_valid,
    input logic    [LANES-1:0]                                   res_ready,
    input logic    [LANES-1:0][                    RESULT_W-1:0] res_data,
    input logic    [LANES-1:0]                                   credit,
    input logic    [LANES-1:0][$clog2(RESULT_QUEUE_DEPTH+1)-1:0] occupancy,
    input logic    [LANES-1:0]                                   ram_write,
    input logic    [LANES-1:0][$clog2(RESULT_QUEUE_DEPTH+1)-1:0] ram_count,
    input logic                                                  bkt_re,
    input logic                                                  bkt_we
);

  localparam int unsigned COUNT_W = $clog2(RESULT_QUEUE_DEPTH + 1);
  localparam int unsigned RELEASE_DELAY = 2;

  logic [LANES-1:0] release_armed;
  logic [LANES-1:0] release_armed_q;

  // Ignore releases of tokens that entered before the last reset
  always_ff @(posedge clk) begin
    if (rst) begin
      release_armed   <= '0;
      release_armed_q <= '0;
    end else begin
      release_armed   <= '1;
      release_armed_q <= release_armed;
    end
  end

  // The control copy is read or written, never both in one cycle
  a_bucket_port :
  assert property (@(posedge clk) disable iff (rst) !(bkt_re && bkt_we));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Result source holds a beat until it is taken
    a_res_valid_held :
    assert property (@(posedge clk) disable iff (rst)
        res_valid[lane] && !res_ready[lane] |=> res_valid[lane]);

    a_res_data_stable :
    assert property (@(posedge clk) disable iff (rst)
        res_valid[lane] && !res_ready[lane] |=> $stable(
        res_data[lane]
    ));

    a_res_reset :
    assert property (@(posedge clk) rst |-> !res_valid[lane]);

    // One credit per result taken
    a_credit :
    assert property (@(posedge clk) credit[lane] == (res_valid[lane] && res_ready[lane]));

    // The credit scheme keeps the queue from overflowing
    a_queue_depth :
    assert property (@(posedge clk) disable iff (rst)
        occupancy[lane] <= COUNT_W'(RESULT_QUEUE_DEPTH));

    a_queue_ram_full :
    assert property (@(posedge clk) disable iff (rst)
        ram_write[lane] |-> ram_count[lane] < COUNT_W'(RESULT_QUEUE_DEPTH));

    // One epoch release per token, two cycles after it arrives
    a_release_follows :
    assert property (@(posedge clk) disable iff (rst)
        in_valid[lane] |-> ##RELEASE_DELAY release_valid[lane] &&
        release_epoch[lane] == $past(
        in_token[lane].epoch, RELEASE_DELAY
    ));

    a_release_cause :
    assert property (@(posedge clk) disable iff (rst)
        release_valid[lane] && release_armed_q[lane] |-> $past(
        in_valid[lane], RELEASE_DELAY
    ));
  end

endmodule

bind gr_nhop gr_nhop_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (in_valid),
    .in_token     (in_token),
    .release_valid(epoch.release_valid),
    .release_epoch(epoch.release_epoch),
    .res_valid    (res_valid),
    .res_ready    (res_ready),
    .res_data     (res_data),
    .credit       (credit.credit),
    .occupancy    ({g_lane[1].u_resq.occupancy, g_lane[0].u_resq.occupancy}),
    .ram_write    ({g_lane[1].u_resq.ram_write, g_lane[0].u_resq.ram_write}),
    .ram_count    ({g_lane[1].u_resq.ram_count, g_lane[0].u_resq.ram_count}),
    .bkt_re       (wr_if.bkt_re),
    .bkt_we       (wr_if.bkt_we)
);
