// Trie level pool read model

module tb_walk_pool
  import gr_pkg::*;
  import tb_walk_pkg::*;
#(
    parameter int unsigned LEVEL = 0,
    parameter bit SYNTHETIC = 1'b0
) (
    input logic clk,
    gr_pool_rd_if.pool rd
);

  localparam int unsigned NODE_LAT = NODE_RD_LAT[LEVEL];
  localparam int unsigned RUN_LAT = RUN_RD_LAT[LEVEL];

  node_t     node_pipe[NODE_LAT];
  root_ext_t root_pipe[NODE_LAT];
  run_t      run_pipe [ RUN_LAT];

  // Answer after the pool's read latency, with junk where no read was presented
  // The first copy of each read stands for all, which the walk checker compares.
  always @(posedge clk) begin
    if (rd.node_en[0]) begin
      node_pipe[0] <= read_node(LEVEL, 32'(rd.node_addr[0]), SYNTHETIC);
      root_pipe[0] <= (LEVEL == 0) ? read_root(32'(rd.node_addr[0])) : random_root();
    end else begin
      node_pipe[0] <= random_node();
      root_pipe[0] <= random_root();
    end
    for (int stage = 1; stage < NODE_LAT; stage++) begin
      node_pipe[stage] <= node_pipe[stage-1];
      root_pipe[stage] <= root_pipe[stage-1];
    end
    if (rd.run_en[0]) begin
      run_pipe[0] <= read_run(LEVEL, 32'(rd.run_addr[0]), SYNTHETIC);
    end else begin
      run_pipe[0] <= random_run();
    end
    for (int stage = 1; stage < RUN_LAT; stage++) begin
      run_pipe[stage] <= run_pipe[stage-1];
    end
  end

  assign rd.node_rdata = node_pipe[NODE_LAT-1];
  assign rd.root_rdata = root_pipe[NODE_LAT-1];
  assign rd.run_rdata  = run_pipe[RUN_LAT-1];

endmodule
