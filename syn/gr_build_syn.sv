// Route rebuilder with flat ports

module gr_build_syn
  import gr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      init_done,

    input  logic                                      cmd_valid,
    output logic                                      cmd_ready,
    input  cmd_t                                      cmd_data,
    output logic                                      cpl_valid,
    input  logic                                      cpl_ready,
    output cpl_t                                      cpl_data,

    output logic      [LEVELS-1:0]                    ctl_node_en,
    output logic      [LEVELS-1:0]                    ctl_node_we,
    output logic      [LEVELS-1:0][    NODE_AW-1:0]   ctl_node_addr,
    output node_t     [LEVELS-1:0]                    ctl_node_wdata,
    output root_ext_t [LEVELS-1:0]                    ctl_root_wdata,
    input  node_t     [LEVELS-1:0]                    ctl_node_rdata,
    input  root_ext_t [LEVELS-1:0]                    ctl_root_rdata,
    output logic      [LEVELS-1:0]                    ctl_run_en,
    output logic      [LEVELS-1:0]                    ctl_run_we,
    output logic      [LEVELS-1:0][ RUN_ROW_AW-1:0]   ctl_run_row,
    output logic      [LEVELS-1:0][  RUN_BANKS-1:0]   ctl_run_wmask,
    output run_t      [LEVELS-1:0][  RUN_BANKS-1:0]   ctl_run_wdata,
    input  run_t      [LEVELS-1:0][  RUN_BANKS-1:0]   ctl_run_rdata,

    output logic                                      alloc_start,
    output logic                                      alloc_add_cmd,
    output logic                                      alloc_node_req,
    output logic      [LEVEL_W-1:0]                   alloc_node_level,
    input  logic                                      alloc_node_ack,
    input  logic                                      alloc_node_ok,
    input  logic      [NODE_AW-1:0]                   alloc_node_index,
    output logic                                      alloc_run_req,
    output logic      [LEVEL_W-1:0]                   alloc_run_level,
    output logic      [ORDER_W-1:0]                   alloc_run_order,
    input  logic                                      alloc_run_ack,
    input  logic                                      alloc_run_ok,
    input  logic      [ RUN_AW-1:0]                   alloc_run_base,
    output logic                                      alloc_retire_valid,
    input  logic                                      alloc_retire_ready,
    output blk_t                                      alloc_retire_blk,
    input  logic                                      alloc_retire_full,
    output logic                                      alloc_publish_req,
    input  logic                                      alloc_publish_grant,
    output logic                                      alloc_abort,
    input  logic                                      alloc_abort_done,
    input  logic                                      alloc_limbo_empty
);

  gr_cmd_if cmd ();
  gr_pool_ctl_if ctl[LEVELS] ();
  gr_alloc_if alloc ();
  gr_csr_if csr ();

  // Command port
  assign cmd.cmd_valid = cmd_valid;
  assign cmd_ready = cmd.cmd_ready;
  assign cmd.cmd_data = cmd_data;
  assign cpl_valid = cmd.cpl_valid;
  assign cmd.cpl_ready = cpl_ready;
  assign cpl_data = cmd.cpl_data;
  assign csr.init_done = init_done;

  // Pool control ports
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign ctl_node_en[level] = ctl[level].node_en;
    assign ctl_node_we[level] = ctl[level].node_we;
    assign ctl_node_addr[level] = ctl[level].node_addr;
    assign ctl_node_wdata[level] = ctl[level].node_wdata;
    assign ctl_root_wdata[level] = ctl[level].root_wdata;
    assign ctl[level].node_rdata = ctl_node_rdata[level];
    assign ctl[level].root_rdata = ctl_root_rdata[level];
    assign ctl_run_en[level] = ctl[level].run_en;
    assign ctl_run_we[level] = ctl[level].run_we;
    assign ctl_run_row[level] = ctl[level].run_row;
    assign ctl_run_wmask[level] = ctl[level].run_wmask;
    assign ctl_run_wdata[level] = ctl[level].run_wdata;
    assign ctl[level].run_rdata = ctl_run_rdata[level];
  end

  // Allocator port
  assign alloc_start = alloc.start;
  assign alloc_add_cmd = alloc.add_cmd;
  assign alloc_node_req = alloc.node_req;
  assign alloc_node_level = alloc.node_level;
  assign alloc.node_ack = alloc_node_ack;
  assign alloc.node_ok = alloc_node_ok;
  assign alloc.node_index = alloc_node_index;
  assign alloc_run_req = alloc.run_req;
  assign alloc_run_level = alloc.run_level;
  assign alloc_run_order = alloc.run_order;
  assign alloc.run_ack = alloc_run_ack;
  assign alloc.run_ok = alloc_run_ok;
  assign alloc.run_base = alloc_run_base;
  assign alloc_retire_valid = alloc.retire_valid;
  assign alloc.retire_ready = alloc_retire_ready;
  assign alloc_retire_blk = alloc.retire_blk;
  assign alloc.retire_full = alloc_retire_full;
  assign alloc_publish_req = alloc.publish_req;
  assign alloc.publish_grant = alloc_publish_grant;
  assign alloc_abort = alloc.abort;
  assign alloc.abort_done = alloc_abort_done;
  assign alloc.limbo_empty = alloc_limbo_empty;

  gr_build u_build (
      .clk  (clk),
      .rst  (rst),
      .cmd  (cmd.engine),
      .ctl  (ctl),
      .alloc(alloc.build),
      .csr  (csr.build)
  );

endmodule
