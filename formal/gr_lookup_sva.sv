// Lookup order and credit assertions

module gr_lookup_sva
  import gr_pkg::*;
#(
    parameter int unsigned DEPTH   = RESULT_QUEUE_DEPTH,
    parameter int unsigned PROBE_W = $clog2(DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst,
    input logic    [LANES-1:0]              key_tvalid,
    input logic    [LANES-1:0]              key_tready,
    input key_t    [LANES-1:0]              key_tdata,
    input logic    [LANES-1:0]              res_tvalid,
    input logic    [LANES-1:0]              res_tready,
    input result_t [LANES-1:0]              res_tdata,
    input logic    [LANES-1:0]              main_valid,
    input logic    [LANES-1:0]              skid_valid,
    input logic    [LANES-1:0][PROBE_W-1:0] credits,
    input logic    [LANES-1:0]              admit,
    input logic    [LANES-1:0]              enqueue,
    input logic    [LANES-1:0]              ram_write,
    input logic    [LANES-1:0][PROBE_W-1:0] occupancy,
    input logic    [LANES-1:0][PROBE_W-1:0] ram_count,
    input logic    [LANES-1:0][        1:0] head_count,
    input logic    [LANES-1:0]              read_pending
);

  localparam int unsigned COUNT_W = 16;

  // Check nothing before the first reset
  // The units' reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the units hold random state.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic               key_fire;
    logic               res_fire;
    logic [COUNT_W-1:0] outstanding_q;
    logic [COUNT_W-1:0] in_flight_q;
    logic [        2:0] expected_tclass;
    logic [        2:0] priorities      [$];

    assign key_fire = key_tvalid[lane] && key_tready[lane];
    assign res_fire = res_tvalid[lane] && res_tready[lane];

    // Count results owed and tokens before the queue
    always_ff @(posedge clk) begin
      if (rst) begin
        outstanding_q <= '0;
        in_flight_q   <= '0;
      end else begin
        outstanding_q <= outstanding_q + COUNT_W'(key_fire) - COUNT_W'(res_fire);
        in_flight_q   <= in_flight_q + COUNT_W'(admit[lane]) - COUNT_W'(enqueue[lane]);
      end
    end

    // Keep the priority of every key in flight, oldest first
    always_ff @(posedge clk) begin
      if (rst) begin
        priorities.delete();
      end else begin
        if (res_fire && (priorities.size() != 0)) begin
          void'(priorities.pop_front());
        end
        if (key_fire) begin
          priorities.push_back(key_tdata[lane].prio);
        end
      end
    end

    assign expected_tclass = (priorities.size() != 0) ? priorities[0] : '0;

    // Order, loss and duplication
    result_has_key :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) res_tvalid[lane] |-> (outstanding_q != '0));

    // Skip results with a rule hit, because a Remark rule replaces the class
    watched_in_turn :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        res_fire && !res_tdata[lane].acl_hit |-> (res_tdata[lane].tclass == expected_tclass));

    watched_on_time :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        key_fire && (outstanding_q == '0) |=>
            !res_tvalid[lane] [* LATENCY - 1] ##1 res_tvalid[lane]);

    // Queue bounds and credits
    queue_bounded :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) occupancy[lane] <= PROBE_W'(DEPTH));

    ram_write_has_room :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ram_write[lane] |-> (ram_count[lane] < PROBE_W'(DEPTH)));

    head_bounded :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (32'(head_count[lane]) + 32'(read_pending[lane])) <= 2);

    credits_balanced :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (COUNT_W'(credits[lane]) + in_flight_q + COUNT_W'(occupancy[lane])) == COUNT_W'(DEPTH));

    // Keep one slot of the intake buffer for every open key port
    key_ready_has_room :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        key_tready[lane] |-> !(main_valid[lane] && skid_valid[lane]));
  end

endmodule

// The counters follow the units, so they take the resets of the intake and
// of every copy in the next-hop unit, not the rst port, which runs
// RESET_STAGES cycles ahead of them.
bind gr_fib gr_lookup_sva u_lookup_sva (
    .clk         (clk),
    .rst         (u_lkfe.rst && (&u_nhop.rst)),
    .key_tvalid  ({key1_tvalid, key0_tvalid}),
    .key_tready  ({key1_tready, key0_tready}),
    .key_tdata   ({key1_tdata, key0_tdata}),
    .res_tvalid  ({res1_tvalid, res0_tvalid}),
    .res_tready  ({res1_tready, res0_tready}),
    .res_tdata   ({res1_tdata, res0_tdata}),
    .main_valid  ({u_lkfe.g_lane[1].u_skid.main_valid, u_lkfe.g_lane[0].u_skid.main_valid}),
    .skid_valid  ({u_lkfe.g_lane[1].u_skid.skid_valid, u_lkfe.g_lane[0].u_skid.skid_valid}),
    .credits     ({u_lkfe.g_lane[1].credits, u_lkfe.g_lane[0].credits}),
    .admit       ({u_lkfe.g_lane[1].admit, u_lkfe.g_lane[0].admit}),
    .enqueue     ({u_nhop.g_lane[1].u_resq.in_valid, u_nhop.g_lane[0].u_resq.in_valid}),
    .ram_write   ({u_nhop.g_lane[1].u_resq.ram_write, u_nhop.g_lane[0].u_resq.ram_write}),
    .occupancy   ({u_nhop.g_lane[1].u_resq.occupancy, u_nhop.g_lane[0].u_resq.occupancy}),
    .ram_count   ({u_nhop.g_lane[1].u_resq.ram_count, u_nhop.g_lane[0].u_resq.ram_count}),
    .head_count  ({u_nhop.g_lane[1].u_resq.head_count, u_nhop.g_lane[0].u_resq.head_count}),
    .read_pending({u_nhop.g_lane[1].u_resq.read_pending, u_nhop.g_lane[0].u_resq.read_pending})
);
