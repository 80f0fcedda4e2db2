// Next-hop resolve and result queue checker

module gr_nhop_chk
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned BKT_WR_LAT = 1,
    parameter int unsigned BKT_RD_LAT = 1,
    parameter int unsigned NH_WR_LAT  = 1,
    parameter int unsigned NH_RD_LAT  = 1
) (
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
    input logic                                                  bkt_we,
    // Lane reads as merged, and their copies
    input logic    [LANES-1:0]                                   bucket_re,
    input logic    [LANES-1:0][                   BUCKET_AW-1:0] bucket_addr,
    input logic    [LANES-1:0][             BKT_READ_COPIES-1:0] bucket_copy_re,
    input logic    [LANES-1:0][BKT_READ_COPIES-1:0][BUCKET_AW-1:0] bucket_copy_addr,
    input logic    [LANES-1:0]                                   nh_re,
    input logic    [LANES-1:0][                        NH_W-1:0] nh_addr,
    input logic    [LANES-1:0][              NH_READ_COPIES-1:0] nh_copy_re,
    input logic    [LANES-1:0][NH_READ_COPIES-1:0][NH_W-1:0]     nh_copy_addr
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int unsigned COUNT_W = $clog2(RESULT_QUEUE_DEPTH + 1);
  // The next hop is presented two cycles after arrival and sampled one
  // cycle less than the lower of its two latencies later, which is where
  // the epoch is released.
  localparam int unsigned NH_SAMPLE = ((NH_RD_LAT < NH_WR_LAT) ? NH_RD_LAT : NH_WR_LAT) - 1;
  localparam int unsigned RELEASE_DELAY = 2 + NH_SAMPLE;
  localparam int unsigned RESQ_LAT = ram_1r1w_lat(RESULT_W, RESULT_QUEUE_DEPTH);

  // Check the latencies that the resolve stage and the result queue support
  initial begin
    a_bucket_latency :
    assert (BKT_WR_LAT >= 1 && BKT_RD_LAT >= 1 && BKT_RD_LAT <= 2)
    else $error("bucket latencies %0d and %0d do not fit the resolve stage", BKT_WR_LAT, BKT_RD_LAT);
    a_nh_latency :
    assert (NH_WR_LAT >= 1 && NH_RD_LAT >= 1 && NH_RD_LAT <= 2)
    else $error("next-hop latencies %0d and %0d do not fit the resolve stage", NH_WR_LAT, NH_RD_LAT);
    a_resq_latency :
    assert (RESQ_LAT == 1)
    else $error("result queue latency %0d, its prefetch needs 1", RESQ_LAT);
  end

  logic [LANES-1:0] release_armed;
  logic [LANES-1:0] release_armed_q;

  // Ignore releases of tokens that entered before the last reset
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      release_armed   <= '0;
      release_armed_q <= '0;
    end else begin
      release_armed   <= '1;
      release_armed_q <= release_armed;
    end
  end

  // The control copy is read or written, never both in one cycle
  a_bucket_port :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(bkt_re && bkt_we));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic bucket_first;
    logic bucket_copies_equal;
    logic nh_first;
    logic nh_copies_equal;

    // Compare the read copies, addresses only where a read is made
    always_comb begin
      bucket_first = (bucket_copy_re[lane][0] == bucket_re[lane]) &&
          (!bucket_re[lane] || (bucket_copy_addr[lane][0] == bucket_addr[lane]));
      bucket_copies_equal = 1'b1;
      for (int copy = 1; copy < BKT_READ_COPIES; copy++) begin
        bucket_copies_equal &= (bucket_copy_re[lane][copy] == bucket_copy_re[lane][0]) &&
            (!bucket_copy_re[lane][0] || (bucket_copy_addr[lane][copy] == bucket_copy_addr[lane][0]));
      end
      nh_first = (nh_copy_re[lane][0] == nh_re[lane]) &&
          (!nh_re[lane] || (nh_copy_addr[lane][0] == nh_addr[lane]));
      nh_copies_equal = 1'b1;
      for (int copy = 1; copy < NH_READ_COPIES; copy++) begin
        nh_copies_equal &= (nh_copy_re[lane][copy] == nh_copy_re[lane][0]) &&
            (!nh_copy_re[lane][0] || (nh_copy_addr[lane][copy] == nh_copy_addr[lane][0]));
      end
    end

    // The first copy of each lane read is the merged request, and every
    // other copy carries the first copy's request
    a_bucket_request :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) bucket_first);

    a_bucket_copies :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) bucket_copies_equal);

    a_nh_request :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) nh_first);

    a_nh_copies :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) nh_copies_equal);

    // Result source holds a beat until it is taken
    a_res_valid_held :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        res_valid[lane] && !res_ready[lane] |=> res_valid[lane]);

    a_res_data_stable :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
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
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        occupancy[lane] <= COUNT_W'(RESULT_QUEUE_DEPTH));

    a_queue_ram_full :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ram_write[lane] |-> ram_count[lane] < COUNT_W'(RESULT_QUEUE_DEPTH));

    // One epoch release per token, at its next-hop sample
    a_release_follows :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        in_valid[lane] |-> ##RELEASE_DELAY release_valid[lane] &&
        release_epoch[lane] == $past(
        in_token[lane].epoch, RELEASE_DELAY
    ));

    a_release_cause :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        release_valid[lane] && release_armed_q[lane] |-> $past(
        in_valid[lane], RELEASE_DELAY
    ));
  end

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_nhop gr_nhop_chk #(
    .BKT_WR_LAT(BKT_WR_LAT),
    .BKT_RD_LAT(BKT_RD_LAT),
    .NH_WR_LAT (NH_WR_LAT),
    .NH_RD_LAT (NH_RD_LAT)
) u_chk (
    .clk          (clk),
    .rst          (&rst),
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
    .bkt_we       (wr_if.bkt_we),
    .bucket_re    ({g_lane[1].u_resolve.bucket_re, g_lane[0].u_resolve.bucket_re}),
    .bucket_addr  ({g_lane[1].u_resolve.bucket_addr, g_lane[0].u_resolve.bucket_addr}),
    .bucket_copy_re({g_lane[1].bkt_re, g_lane[0].bkt_re}),
    .bucket_copy_addr({g_lane[1].bkt_addr, g_lane[0].bkt_addr}),
    .nh_re        ({g_lane[1].u_resolve.nh_request, g_lane[0].u_resolve.nh_request}),
    .nh_addr      ({g_lane[1].u_resolve.nh_pick, g_lane[0].u_resolve.nh_pick}),
    .nh_copy_re   ({g_lane[1].nh_re, g_lane[0].nh_re}),
    .nh_copy_addr ({g_lane[1].nh_addr, g_lane[0].nh_addr})
);
