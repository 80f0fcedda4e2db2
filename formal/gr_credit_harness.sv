// Result credit and queue proof

module gr_credit_harness
  import gr_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   init_done,
    input logic      [      31:0]                 hash_seed,
    input logic      [       4:0]                 hash_rotate,
    input logic      [ LANES-1:0]                 key_tvalid,
    input key_t      [ LANES-1:0]                 key_tdata,
    input logic      [ LANES-1:0]                 res_tready,
    input logic                                   epoch_advance,
    input logic      [LEVELS-1:0]                 pool_node_en,
    input logic      [LEVELS-1:0]                 pool_node_we,
    input logic      [LEVELS-1:0][   NODE_AW-1:0] pool_node_addr,
    input node_t     [LEVELS-1:0]                 pool_node_wdata,
    input root_ext_t [LEVELS-1:0]                 pool_root_wdata,
    input logic      [LEVELS-1:0]                 pool_run_en,
    input logic      [LEVELS-1:0]                 pool_run_we,
    input logic      [LEVELS-1:0][RUN_ROW_AW-1:0] pool_run_row,
    input logic      [LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wmask,
    input run_t      [LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wdata,
    input logic                                   nhop_cmd_valid,
    input cmd_t                                   nhop_cmd_data,
    input logic                                   nhop_cpl_ready
);

  localparam int unsigned STAGES = 4 + WALK_CYCLES;
  localparam int unsigned DEPTH = RESULT_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PROBE_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_W = PROBE_W + 1;

  logic                  started = 1'b0;
  logic    [  LANES-1:0] key_tready;
  logic    [  LANES-1:0] res_tvalid;
  result_t [  LANES-1:0] res_tdata;
  logic    [EPOCH_W-1:0] epoch;

  // Probed state of the lane
  logic    [ STAGES-1:0] stage_valid;
  logic    [ STAGES-1:0] stage_bit;
  logic                  main_valid;
  logic                  skid_valid;
  logic                  main_bit;
  logic                  skid_bit;
  logic    [PROBE_W-1:0] credits;
  logic                  admit;
  logic                  enqueue;
  logic                  ram_write;
  logic    [PROBE_W-1:0] occupancy;
  logic    [PROBE_W-1:0] ram_count;
  logic    [        1:0] head_count;
  logic                  read_pending;
  logic    [  PTR_W-1:0] read_ptr;
  logic    [  PTR_W-1:0] write_ptr;
  result_t [        1:0] head_data;
  result_t               ram_rdata;
  logic    [  PTR_W-1:0] ram_addr;
  result_t               ram_word;
  logic    [COUNT_W-1:0] in_flight_q;
  logic    [COUNT_W-1:0] stage_count;

  gr_lookup_path #(
      .PROBE_LANE(LANE)
  ) u_path (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .hash_seed         (hash_seed),
      .hash_rotate       (hash_rotate),
      .key_tvalid        (key_tvalid),
      .key_tready        (key_tready),
      .key_tdata         (key_tdata),
      .res_tvalid        (res_tvalid),
      .res_tready        (res_tready),
      .res_tdata         (res_tdata),
      .epoch_advance     (epoch_advance),
      .epoch             (epoch),
      .pool_node_en      (pool_node_en),
      .pool_node_we      (pool_node_we),
      .pool_node_addr    (pool_node_addr),
      .pool_node_wdata   (pool_node_wdata),
      .pool_root_wdata   (pool_root_wdata),
      .pool_run_en       (pool_run_en),
      .pool_run_we       (pool_run_we),
      .pool_run_row      (pool_run_row),
      .pool_run_wmask    (pool_run_wmask),
      .pool_run_wdata    (pool_run_wdata),
      .nhop_cmd_valid    (nhop_cmd_valid),
      .nhop_cmd_ready    (),
      .nhop_cmd_data     (nhop_cmd_data),
      .nhop_cpl_valid    (),
      .nhop_cpl_ready    (nhop_cpl_ready),
      .probe_stage_valid (stage_valid),
      .probe_stage_bit   (stage_bit),
      .probe_main_valid  (main_valid),
      .probe_skid_valid  (skid_valid),
      .probe_main_bit    (main_bit),
      .probe_skid_bit    (skid_bit),
      .probe_credits     (credits),
      .probe_admit       (admit),
      .probe_enqueue     (enqueue),
      .probe_ram_write   (ram_write),
      .probe_occupancy   (occupancy),
      .probe_ram_count   (ram_count),
      .probe_head_count  (head_count),
      .probe_read_pending(read_pending),
      .probe_read_ptr    (read_ptr),
      .probe_write_ptr   (write_ptr),
      .probe_head_data   (head_data),
      .probe_ram_rdata   (ram_rdata),
      .probe_ram_addr    (ram_addr),
      .probe_ram_word    (ram_word),
      .probe_tag_valid   (),
      .probe_tag         (),
      .probe_inflight    ()
  );

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Count tokens between admission and the queue
  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(admit) - COUNT_W'(enqueue);
    end
  end

  always_comb begin
    stage_count = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_count = stage_count + COUNT_W'(stage_valid[stage]);
    end
  end

  assign ram_addr = '0;

`ifdef GR_KEY_READY_CHECK
  // Check that an open key port has room in the two-entry intake buffer
  always_comb begin
    if (started && !rst) begin
      key_ready_has_room : assert (!key_tready[LANE] || !(main_valid && skid_valid));
    end
  end
`else
  // Check the queue bounds and the credit balance
  always_comb begin
    if (started && !rst) begin
      skid_ordered : assert (!skid_valid || main_valid);
      stages_counted : assert (in_flight_q == stage_count);
      credits_balanced :
      assert ((COUNT_W'(credits) + in_flight_q + COUNT_W'(occupancy)) == COUNT_W'(DEPTH));
      head_bounded : assert ((COUNT_W'(head_count) + COUNT_W'(read_pending)) <= COUNT_W'(2));
      ram_bounded : assert (ram_count <= PROBE_W'(DEPTH));
      ram_pointers : assert (write_ptr == read_ptr + PTR_W'(ram_count));
      queue_bounded : assert (occupancy <= PROBE_W'(DEPTH));
      ram_write_has_room : assert (!ram_write || (ram_count < PROBE_W'(DEPTH)));
    end
  end
`endif

endmodule
