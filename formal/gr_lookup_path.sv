// Lookup path under proof

module gr_lookup_path
  import gr_pkg::*;
#(
    parameter int unsigned PROBE_LANE = 0,
    parameter int unsigned STAGES = 4 + WALK_CYCLES,
    parameter int unsigned PTR_W = $clog2(RESULT_QUEUE_DEPTH),
    parameter int unsigned COUNT_W = $clog2(RESULT_QUEUE_DEPTH + 1),
    parameter int unsigned RELEASE_STAGES = 2 + WALK_CYCLES
) (
    input logic        clk,
    input logic        rst,
    input logic        init_done,
    input logic [31:0] hash_seed,
    input logic [ 4:0] hash_rotate,

    // Key and result lanes
    input  logic    [LANES-1:0] key_tvalid,
    output logic    [LANES-1:0] key_tready,
    input  key_t    [LANES-1:0] key_tdata,
    output logic    [LANES-1:0] res_tvalid,
    input  logic    [LANES-1:0] res_tready,
    output result_t [LANES-1:0] res_tdata,

    // Epoch advance, as a publish grant would drive it
    input  logic               epoch_advance,
    output logic [EPOCH_W-1:0] epoch,

    // Pool write ports, one per level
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

    // Next-hop command port
    input  logic nhop_cmd_valid,
    output logic nhop_cmd_ready,
    input  cmd_t nhop_cmd_data,
    output logic nhop_cpl_valid,
    input  logic nhop_cpl_ready,

    // Observation of one lane, oldest stage first
    output logic    [ STAGES-1:0] probe_stage_valid,
    output logic    [ STAGES-1:0] probe_stage_bit,
    output logic                  probe_main_valid,
    output logic                  probe_skid_valid,
    output logic                  probe_main_bit,
    output logic                  probe_skid_bit,
    output logic    [COUNT_W-1:0] probe_credits,
    output logic                  probe_admit,
    output logic                  probe_enqueue,
    output logic                  probe_ram_write,
    output logic    [COUNT_W-1:0] probe_occupancy,
    output logic    [COUNT_W-1:0] probe_ram_count,
    output logic    [        1:0] probe_head_count,
    output logic                  probe_read_pending,
    output logic    [  PTR_W-1:0] probe_read_ptr,
    output logic    [  PTR_W-1:0] probe_write_ptr,
    output result_t [        1:0] probe_head_data,
    output result_t               probe_ram_rdata,
    input  logic    [  PTR_W-1:0] probe_ram_addr,
    output result_t               probe_ram_word,

    // Epoch tags of the stages up to the release, both lanes
    output logic [ LANES-1:0][RELEASE_STAGES-1:0]              probe_tag_valid,
    output logic [ LANES-1:0][RELEASE_STAGES-1:0][EPOCH_W-1:0] probe_tag,
    output logic [EPOCHS-1:0][               7:0]              probe_inflight
);

  gr_csr_if csr_if ();
  gr_acl_key_if acl_key_if ();
  gr_epoch_if epoch_if ();
  gr_credit_if credit_if ();
  gr_acl_res_if acl_if ();
  gr_cmd_if nhop_cmd_if ();
  gr_lookup_if lane0_if[LEVELS+1] ();
  gr_lookup_if lane1_if[LEVELS+1] ();
  gr_pool_rd_if rd0_if[LEVELS] ();
  gr_pool_rd_if rd1_if[LEVELS] ();
  gr_pool_ctl_if ctl_if[LEVELS] ();

  // Drive the configuration
  assign csr_if.init_done   = init_done;
  assign csr_if.hash_seed   = hash_seed;
  assign csr_if.hash_rotate = hash_rotate;
  assign acl_if.res         = '0;

  // Intake
  gr_lkfe u_lkfe (
      .clk        (clk),
      .rst        (rst),
      .key0_tvalid(key_tvalid[0]),
      .key0_tready(key_tready[0]),
      .key0_tdata (key_tdata[0]),
      .key1_tvalid(key_tvalid[1]),
      .key1_tready(key_tready[1]),
      .key1_tdata (key_tdata[1]),
      .csr        (csr_if.lkfe),
      .epoch      (epoch_if.lkfe),
      .credit     (credit_if.lkfe),
      .out0       (lane0_if[0]),
      .out1       (lane1_if[0]),
      .acl_key    (acl_key_if.lkfe)
  );

  // Level stages and pools
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic unused_init_done;

    assign ctl_if[level].node_en    = pool_node_en[level];
    assign ctl_if[level].node_we    = pool_node_we[level];
    assign ctl_if[level].node_addr  = pool_node_addr[level];
    assign ctl_if[level].node_wdata = pool_node_wdata[level];
    assign ctl_if[level].root_wdata = pool_root_wdata[level];
    assign ctl_if[level].run_en     = pool_run_en[level];
    assign ctl_if[level].run_we     = pool_run_we[level];
    assign ctl_if[level].run_row    = pool_run_row[level];
    assign ctl_if[level].run_wmask  = pool_run_wmask[level];
    assign ctl_if[level].run_wdata  = pool_run_wdata[level];

    gr_walk #(
        .LEVEL(level)
    ) u_walk0 (
        .clk(clk),
        .rst(rst),
        .in (lane0_if[level]),
        .out(lane0_if[level+1]),
        .rd (rd0_if[level])
    );

    gr_walk #(
        .LEVEL(level)
    ) u_walk1 (
        .clk(clk),
        .rst(rst),
        .in (lane1_if[level]),
        .out(lane1_if[level+1]),
        .rd (rd1_if[level])
    );

    gr_pool #(
        .LEVEL(level)
    ) u_pool (
        .clk      (clk),
        .rst      (rst),
        .rd0      (rd0_if[level]),
        .rd1      (rd1_if[level]),
        .ctl      (ctl_if[level]),
        .init_done(unused_init_done)
    );
  end

  // Resolve and result queues
  assign nhop_cmd_if.cmd_valid = nhop_cmd_valid;
  assign nhop_cmd_if.cmd_data  = nhop_cmd_data;
  assign nhop_cmd_if.cpl_ready = nhop_cpl_ready;
  assign nhop_cmd_ready        = nhop_cmd_if.cmd_ready;
  assign nhop_cpl_valid        = nhop_cmd_if.cpl_valid;

  gr_nhop u_nhop (
      .clk      (clk),
      .rst      (rst),
      .in0      (lane0_if[LEVELS]),
      .in1      (lane1_if[LEVELS]),
      .acl      (acl_if.nhop),
      .epoch    (epoch_if.nhop),
      .credit   (credit_if.nhop),
      .cmd      (nhop_cmd_if.engine),
      .csr      (csr_if.nhop),
      .res_valid(res_tvalid),
      .res_ready(res_tready),
      .res_data (res_tdata)
  );

  // Epoch counters on the real admit and release
  gr_alloc_epoch u_epoch (
      .clk          (clk),
      .rst          (rst),
      .admit        (epoch_if.admit),
      .release_valid(epoch_if.release_valid),
      .release_epoch(epoch_if.release_epoch),
      .advance      (epoch_advance),
      .epoch        (epoch_if.epoch),
      .next_epoch   (),
      .oldest       (),
      .next_empty   (),
      .inflight     (csr_if.epoch_inflight)
  );

  assign epoch = epoch_if.epoch;

  // Probe the resolve stages and the result queue
  assign probe_stage_valid[0] = u_nhop.g_lane[PROBE_LANE].u_resolve.out_valid;
  assign probe_stage_valid[1] = u_nhop.g_lane[PROBE_LANE].u_resolve.format_valid;
  assign probe_stage_valid[2] = u_nhop.g_lane[PROBE_LANE].u_resolve.nh_valid;
  assign probe_stage_valid[3] = u_nhop.g_lane[PROBE_LANE].u_resolve.bucket_valid;
  assign probe_stage_bit[0] = u_nhop.g_lane[PROBE_LANE].u_resolve.out_result.tclass[0];
  assign probe_stage_bit[1] = u_nhop.g_lane[PROBE_LANE].u_resolve.format_stage.tclass[0];
  assign probe_stage_bit[2] = u_nhop.g_lane[PROBE_LANE].u_resolve.nh_stage.tclass[0];
  assign probe_stage_bit[3] = u_nhop.g_lane[PROBE_LANE].u_resolve.bucket_stage.tclass[0];

  // Probe the level stages from the last level down
  for (genvar level = 0; level < LEVELS; level++) begin : g_probe
    localparam int unsigned CYCLES = level_cycles(level);
    localparam int unsigned BASE = 4 + WALK_CYCLES - level_start(level + 1);
    if (PROBE_LANE == 0) begin : g_lane0
      assign probe_stage_valid[BASE] = g_level[level].u_walk0.out_valid;
      assign probe_stage_bit[BASE]   = g_level[level].u_walk0.out_token.prio[0];
      for (genvar stage = 0; stage < CYCLES - 1; stage++) begin : g_stage
        assign probe_stage_valid[BASE+CYCLES-1-stage] = g_level[level].u_walk0.stage_valid[stage];
        assign probe_stage_bit[BASE+CYCLES-1-stage] =
            g_level[level].u_walk0.stage_q[stage].token.prio[0];
      end
    end else begin : g_lane1
      assign probe_stage_valid[BASE] = g_level[level].u_walk1.out_valid;
      assign probe_stage_bit[BASE]   = g_level[level].u_walk1.out_token.prio[0];
      for (genvar stage = 0; stage < CYCLES - 1; stage++) begin : g_stage
        assign probe_stage_valid[BASE+CYCLES-1-stage] = g_level[level].u_walk1.stage_valid[stage];
        assign probe_stage_bit[BASE+CYCLES-1-stage] =
            g_level[level].u_walk1.stage_q[stage].token.prio[0];
      end
    end
  end

  // Probe the epoch tags from the release stage down to the first level
  for (genvar lane = 0; lane < LANES; lane++) begin : g_tag
    assign probe_tag_valid[lane][0] = u_nhop.g_lane[lane].u_resolve.nh_valid;
    assign probe_tag_valid[lane][1] = u_nhop.g_lane[lane].u_resolve.bucket_valid;
    assign probe_tag[lane][0] = u_nhop.g_lane[lane].u_resolve.nh_stage.epoch;
    assign probe_tag[lane][1] = u_nhop.g_lane[lane].u_resolve.bucket_stage.epoch;
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_tag_level
    localparam int unsigned CYCLES = level_cycles(level);
    localparam int unsigned BASE = 2 + WALK_CYCLES - level_start(level + 1);
    assign probe_tag_valid[0][BASE] = g_level[level].u_walk0.out_valid;
    assign probe_tag_valid[1][BASE] = g_level[level].u_walk1.out_valid;
    assign probe_tag[0][BASE] = g_level[level].u_walk0.out_token.epoch;
    assign probe_tag[1][BASE] = g_level[level].u_walk1.out_token.epoch;
    for (genvar stage = 0; stage < CYCLES - 1; stage++) begin : g_stage
      assign probe_tag_valid[0][BASE+CYCLES-1-stage] = g_level[level].u_walk0.stage_valid[stage];
      assign probe_tag_valid[1][BASE+CYCLES-1-stage] = g_level[level].u_walk1.stage_valid[stage];
      assign probe_tag[0][BASE+CYCLES-1-stage] = g_level[level].u_walk0.stage_q[stage].token.epoch;
      assign probe_tag[1][BASE+CYCLES-1-stage] = g_level[level].u_walk1.stage_q[stage].token.epoch;
    end
  end

  assign probe_inflight = csr_if.epoch_inflight;

  // Probe the intake and the result queue
  key_t main_key;
  key_t skid_key;

  assign probe_main_valid   = u_lkfe.g_lane[PROBE_LANE].u_skid.main_valid;
  assign probe_skid_valid   = u_lkfe.g_lane[PROBE_LANE].u_skid.skid_valid;
  assign main_key           = u_lkfe.g_lane[PROBE_LANE].u_skid.main_data;
  assign skid_key           = u_lkfe.g_lane[PROBE_LANE].u_skid.skid_data;
  assign probe_main_bit     = main_key.prio[0];
  assign probe_skid_bit     = skid_key.prio[0];
  assign probe_credits      = u_lkfe.g_lane[PROBE_LANE].credits;
  assign probe_admit        = u_lkfe.g_lane[PROBE_LANE].admit;
  assign probe_enqueue      = u_nhop.g_lane[PROBE_LANE].u_resq.in_valid;
  assign probe_ram_write    = u_nhop.g_lane[PROBE_LANE].u_resq.ram_write;
  assign probe_occupancy    = u_nhop.g_lane[PROBE_LANE].u_resq.occupancy;
  assign probe_ram_count    = u_nhop.g_lane[PROBE_LANE].u_resq.ram_count;
  assign probe_head_count   = u_nhop.g_lane[PROBE_LANE].u_resq.head_count;
  assign probe_read_pending = u_nhop.g_lane[PROBE_LANE].u_resq.read_pending;
  assign probe_read_ptr     = u_nhop.g_lane[PROBE_LANE].u_resq.read_ptr;
  assign probe_write_ptr    = u_nhop.g_lane[PROBE_LANE].u_resq.write_ptr;
  assign probe_head_data    = u_nhop.g_lane[PROBE_LANE].u_resq.head_data;
  assign probe_ram_rdata    = u_nhop.g_lane[PROBE_LANE].u_resq.ram_rdata;
  assign probe_ram_word     = u_nhop.g_lane[PROBE_LANE].u_resq.u_ram.g_flops.mem[probe_ram_addr];

endmodule
