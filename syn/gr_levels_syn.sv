// Two adjacent level stages of both lanes with their pools

module gr_levels_syn
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 2,
    localparam int unsigned STAGES = 2
) (
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic      [ LANES-1:0]                 in_valid,
    input  lookup_t   [ LANES-1:0]                 in_token,
    input  logic      [ LANES-1:0]                 in_ahead_valid,
    input  lookup_t   [ LANES-1:0]                 in_ahead_token,
    input  logic      [ LANES-1:0][NODE_READ_COPIES-1:0] in_ahead_node_en,
    input  logic      [ LANES-1:0][NODE_READ_COPIES-1:0][NODE_AW-1:0] in_ahead_node_addr,
    output logic      [ LANES-1:0]                 out_valid,
    output lookup_t   [ LANES-1:0]                 out_token,
    output logic      [ LANES-1:0]                 out_ahead_valid,
    output lookup_t   [ LANES-1:0]                 out_ahead_token,
    output logic      [ LANES-1:0][NODE_READ_COPIES-1:0] out_ahead_node_en,
    output logic      [ LANES-1:0][NODE_READ_COPIES-1:0][NODE_AW-1:0] out_ahead_node_addr,
    input  logic      [STAGES-1:0]                 ctl_node_en,
    input  logic      [STAGES-1:0]                 ctl_node_we,
    input  logic      [STAGES-1:0][   NODE_AW-1:0] ctl_node_addr,
    input  node_t     [STAGES-1:0]                 ctl_node_wdata,
    input  root_ext_t [STAGES-1:0]                 ctl_root_wdata,
    output node_t     [STAGES-1:0]                 ctl_node_rdata,
    output root_ext_t [STAGES-1:0]                 ctl_root_rdata,
    input  logic      [STAGES-1:0]                 ctl_run_en,
    input  logic      [STAGES-1:0]                 ctl_run_we,
    input  logic      [STAGES-1:0][RUN_ROW_AW-1:0] ctl_run_row,
    input  logic      [STAGES-1:0][ RUN_BANKS-1:0] ctl_run_wmask,
    input  run_t      [STAGES-1:0][ RUN_BANKS-1:0] ctl_run_wdata,
    output run_t      [STAGES-1:0][ RUN_BANKS-1:0] ctl_run_rdata,
    output logic      [STAGES-1:0]                 init_done
);

  gr_lookup_if link[STAGES+1][LANES] ();
  gr_pool_rd_if rd[STAGES][LANES] ();
  gr_pool_ctl_if ctl[STAGES] ();

  // Join the lanes at both ends
  for (genvar lane = 0; lane < LANES; lane++) begin : g_port
    assign link[0][lane].valid = in_valid[lane];
    assign link[0][lane].token = in_token[lane];
    assign link[0][lane].ahead_valid = in_ahead_valid[lane];
    assign link[0][lane].ahead_token = in_ahead_token[lane];
    assign link[0][lane].ahead_node_en = in_ahead_node_en[lane];
    assign link[0][lane].ahead_node_addr = in_ahead_node_addr[lane];
    assign out_valid[lane] = link[STAGES][lane].valid;
    assign out_token[lane] = link[STAGES][lane].token;
    assign out_ahead_valid[lane] = link[STAGES][lane].ahead_valid;
    assign out_ahead_token[lane] = link[STAGES][lane].ahead_token;
    assign out_ahead_node_en[lane] = link[STAGES][lane].ahead_node_en;
    assign out_ahead_node_addr[lane] = link[STAGES][lane].ahead_node_addr;
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    // Join the control port
    assign ctl[stage].node_en = ctl_node_en[stage];
    assign ctl[stage].node_we = ctl_node_we[stage];
    assign ctl[stage].node_addr = ctl_node_addr[stage];
    assign ctl[stage].node_wdata = ctl_node_wdata[stage];
    assign ctl[stage].root_wdata = ctl_root_wdata[stage];
    assign ctl_node_rdata[stage] = ctl[stage].node_rdata;
    assign ctl_root_rdata[stage] = ctl[stage].root_rdata;
    assign ctl[stage].run_en = ctl_run_en[stage];
    assign ctl[stage].run_we = ctl_run_we[stage];
    assign ctl[stage].run_row = ctl_run_row[stage];
    assign ctl[stage].run_wmask = ctl_run_wmask[stage];
    assign ctl[stage].run_wdata = ctl_run_wdata[stage];
    assign ctl_run_rdata[stage] = ctl[stage].run_rdata;

    // Walk one lane each
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      gr_walk #(
          .LEVEL(LEVEL + stage)
      ) u_walk (
          .clk(clk),
          .rst(rst),
          .in (link[stage][lane].dst),
          .out(link[stage+1][lane].src),
          .rd (rd[stage][lane].walk)
      );
    end

    gr_pool #(
        .LEVEL(LEVEL + stage)
    ) u_pool (
        .clk      (clk),
        .rst      (rst),
        .rd0      (rd[stage][0].pool),
        .rd1      (rd[stage][1].pool),
        .ctl      (ctl[stage].pool),
        .init_done(init_done[stage])
    );
  end

endmodule
