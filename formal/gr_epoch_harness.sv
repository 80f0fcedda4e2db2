// Epoch counter proof

module gr_epoch_harness
  import gr_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    init_done,
    input logic      [       31:0]                 hash_seed,
    input logic      [        4:0]                 hash_rotate,
    input logic      [  LANES-1:0]                 key_tvalid,
    input key_t      [  LANES-1:0]                 key_tdata,
    input logic      [  LANES-1:0]                 res_tready,
    input logic                                    epoch_advance,
    input logic      [ LEVELS-1:0]                 pool_node_en,
    input logic      [ LEVELS-1:0]                 pool_node_we,
    input logic      [ LEVELS-1:0][   NODE_AW-1:0] pool_node_addr,
    input node_t     [ LEVELS-1:0]                 pool_node_wdata,
    input root_ext_t [ LEVELS-1:0]                 pool_root_wdata,
    input logic      [ LEVELS-1:0]                 pool_run_en,
    input logic      [ LEVELS-1:0]                 pool_run_we,
    input logic      [ LEVELS-1:0][RUN_ROW_AW-1:0] pool_run_row,
    input logic      [ LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wmask,
    input run_t      [ LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wdata,
    input logic                                    nhop_cmd_valid,
    input cmd_t                                    nhop_cmd_data,
    input logic                                    nhop_cpl_ready,
    input logic      [EPOCH_W-1:0]                 watched_tag
);

  localparam int unsigned STAGES = 4 + WALK_CYCLES;
  localparam int unsigned RELEASE_STAGES = 2 + WALK_CYCLES;
  localparam int unsigned DEPTH = RESULT_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PROBE_W = $clog2(DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned SUM_W = INFLIGHT_W + 2;

  logic                                                   started = 1'b0;
  logic    [  LANES-1:0]                                  key_tready;
  logic    [  LANES-1:0]                                  res_tvalid;
  result_t [  LANES-1:0]                                  res_tdata;
  logic    [EPOCH_W-1:0]                                  epoch;

  // Probe outputs, mostly unused here
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ STAGES-1:0]                                  stage_valid;
  logic    [ STAGES-1:0]                                  stage_bit;
  logic                                                   main_valid;
  logic                                                   skid_valid;
  logic                                                   main_bit;
  logic                                                   skid_bit;
  logic    [PROBE_W-1:0]                                  credits;
  logic                                                   admit;
  logic                                                   enqueue;
  logic                                                   ram_write;
  logic    [PROBE_W-1:0]                                  occupancy;
  logic    [PROBE_W-1:0]                                  ram_count;
  logic    [        1:0]                                  head_count;
  logic                                                   read_pending;
  logic    [  PTR_W-1:0]                                  read_ptr;
  logic    [  PTR_W-1:0]                                  write_ptr;
  result_t [        1:0]                                  head_data;
  result_t                                                ram_rdata;
  result_t                                                ram_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  PTR_W-1:0]                                  ram_addr;
  logic    [  LANES-1:0][RELEASE_STAGES-1:0]              tag_valid;
  logic    [  LANES-1:0][RELEASE_STAGES-1:0][EPOCH_W-1:0] tag;
  logic    [ EPOCHS-1:0][    INFLIGHT_W-1:0]              inflight;

  logic    [  SUM_W-1:0]                                  staged;
  logic    [  SUM_W-1:0]                                  admitted;
  logic    [  SUM_W-1:0]                                  released;
  logic    [  SUM_W-1:0]                                  counted;
  logic    [  LANES-1:0]                                  lane_admit;
  logic    [EPOCH_W-1:0]                                  watched_tag_q;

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
      .probe_tag_valid   (tag_valid),
      .probe_tag         (tag),
      .probe_inflight    (inflight)
  );

  assign ram_addr   = '0;
  assign lane_admit = {u_path.u_lkfe.g_lane[1].admit, u_path.u_lkfe.g_lane[0].admit};

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Hold the watched epoch for the whole run
  always_ff @(posedge clk) begin
    watched_tag_q <= watched_tag;
  end

  always_comb begin
    if (started) begin
      assume (watched_tag == watched_tag_q);
    end
  end

  // Count the stages, admits and releases of the watched epoch
  always_comb begin
    staged   = '0;
    admitted = '0;
    released = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = 0; stage < RELEASE_STAGES; stage++) begin
        if (tag_valid[lane][stage] && (tag[lane][stage] == watched_tag)) begin
          staged = staged + 1'b1;
        end
      end
      if (tag_valid[lane][0] && (tag[lane][0] == watched_tag)) begin
        released = released + 1'b1;
      end
      if (lane_admit[lane] && (epoch == watched_tag)) begin
        admitted = admitted + 1'b1;
      end
    end
  end

  assign counted = SUM_W'(inflight[watched_tag]);

  // Check the counter against the tags in flight
  always_comb begin
    if (started && !rst) begin
      inflight_never_underflows : assert ((counted + admitted) >= released);
      inflight_never_overflows : assert ((counted + admitted) <= SUM_W'((1 << INFLIGHT_W) - 1));
      inflight_counts_tags : assert (counted == staged);
    end
  end

endmodule
