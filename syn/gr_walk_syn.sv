// Level stage with flat ports

module gr_walk_syn
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 1
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               in_valid,
    input  lookup_t            in_token,
    output logic               out_valid,
    output lookup_t            out_token,
    output logic [NODE_READ_COPIES-1:0]              node_en,
    output logic [NODE_READ_COPIES-1:0][NODE_AW-1:0] node_addr,
    input  node_t              node_rdata,
    input  root_ext_t          root_rdata,
    output logic [ RUN_READ_COPIES-1:0]              run_en,
    output logic [ RUN_READ_COPIES-1:0][ RUN_AW-1:0] run_addr,
    input  run_t               run_rdata
);

  gr_lookup_if in ();
  gr_lookup_if out ();
  gr_pool_rd_if rd ();

  assign in.valid = in_valid;
  assign in.token = in_token;
  assign out_valid = out.valid;
  assign out_token = out.token;

  assign node_en = rd.node_en;
  assign node_addr = rd.node_addr;
  assign rd.node_rdata = node_rdata;
  assign rd.root_rdata = root_rdata;
  assign run_en = rd.run_en;
  assign run_addr = rd.run_addr;
  assign rd.run_rdata = run_rdata;

  gr_walk #(
      .LEVEL(LEVEL)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .in (in.dst),
      .out(out.src),
      .rd (rd.walk)
  );

endmodule
