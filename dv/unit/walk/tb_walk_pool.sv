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

  // Answer one cycle after the enable and return junk otherwise
  always @(posedge clk) begin
    if (rd.node_en) begin
      rd.node_rdata <= read_node(LEVEL, 32'(rd.node_addr), SYNTHETIC);
      rd.root_rdata <= (LEVEL == 0) ? read_root(32'(rd.node_addr)) : random_root();
    end else begin
      rd.node_rdata <= random_node();
      rd.root_rdata <= random_root();
    end
    if (rd.run_en) begin
      rd.run_rdata <= read_run(LEVEL, 32'(rd.run_addr), SYNTHETIC);
    end else begin
      rd.run_rdata <= random_run();
    end
  end

endmodule
