// Level stage of both lanes with its pools

module gr_level_syn
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 8
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic       [ LANES-1:0]           in_valid,
    input  lookup_t    [ LANES-1:0]           in_token,
    output logic       [ LANES-1:0]           out_valid,
    output lookup_t    [ LANES-1:0]           out_token,
    input  logic                              ctl_node_en,
    input  logic                              ctl_node_we,
    input  logic       [NODE_AW-1:0]          ctl_node_addr,
    input  node_t                             ctl_node_wdata,
    input  root_ext_t                         ctl_root_wdata,
    output node_t                             ctl_node_rdata,
    output root_ext_t                         ctl_root_rdata,
    input  logic                              ctl_run_en,
    input  logic                              ctl_run_we,
    input  logic       [RUN_ROW_AW-1:0]       ctl_run_row,
    input  logic       [RUN_BANKS-1:0]        ctl_run_wmask,
    input  run_t       [RUN_BANKS-1:0]        ctl_run_wdata,
    output run_t       [RUN_BANKS-1:0]        ctl_run_rdata,
    output logic                              init_done
);

  gr_lookup_if in[LANES] ();
  gr_lookup_if out[LANES] ();
  gr_pool_rd_if rd[LANES] ();
  gr_pool_ctl_if ctl ();

  // Join the control port
  assign ctl.node_en = ctl_node_en;
  assign ctl.node_we = ctl_node_we;
  assign ctl.node_addr = ctl_node_addr;
  assign ctl.node_wdata = ctl_node_wdata;
  assign ctl.root_wdata = ctl_root_wdata;
  assign ctl_node_rdata = ctl.node_rdata;
  assign ctl_root_rdata = ctl.root_rdata;
  assign ctl.run_en = ctl_run_en;
  assign ctl.run_we = ctl_run_we;
  assign ctl.run_row = ctl_run_row;
  assign ctl.run_wmask = ctl_run_wmask;
  assign ctl.run_wdata = ctl_run_wdata;
  assign ctl_run_rdata = ctl.run_rdata;

  // Walk one lane each
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign in[lane].valid = in_valid[lane];
    assign in[lane].token = in_token[lane];
    assign out_valid[lane] = out[lane].valid;
    assign out_token[lane] = out[lane].token;

    gr_walk #(
        .LEVEL(LEVEL)
    ) u_walk (
        .clk(clk),
        .rst(rst),
        .in (in[lane].dst),
        .out(out[lane].src),
        .rd (rd[lane].walk)
    );
  end

  gr_pool #(
      .LEVEL(LEVEL)
  ) u_pool (
      .clk      (clk),
      .rst      (rst),
      .rd0      (rd[0].pool),
      .rd1      (rd[1].pool),
      .ctl      (ctl.pool),
      .init_done(init_done)
  );

endmodule
