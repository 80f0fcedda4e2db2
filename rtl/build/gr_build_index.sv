// Run index of one entry

module gr_build_index
  import gr_pkg::*;
(
    input  logic               clk,
    input  node_t              node,
    input  logic  [STRIDE-1:0] entry,
    output logic  [STRIDE-1:0] index
);

  localparam int unsigned GROUP = (FANOUT >= 16) ? 16 : FANOUT;
  localparam int unsigned GROUP_COUNT = FANOUT / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);
  localparam int unsigned SUM_W = STRIDE + 1;

  logic [FANOUT-1:0] entry_mask;
  logic [FANOUT-1:0] masked;
  logic [GROUP_COUNT-1:0][GROUP_CNT_W-1:0] partial_q;
  logic [STRIDE-1:0] sparse_index;
  logic [STRIDE-1:0] sparse_index_q;
  logic sparse_q;
  logic [SUM_W-1:0] total;

  // Mask the bitmap up to the entry
  always_comb begin
    for (int bit_index = 0; bit_index < FANOUT; bit_index++) begin
      entry_mask[bit_index] = (STRIDE'(bit_index) <= entry);
    end
  end

  assign masked = dense_bitmap(node) & entry_mask;

  // Count the sparse starts at or below the entry
  always_comb begin
    sparse_index = '0;
    for (int run = 1; run < SPARSE_RUNS; run++) begin
      if ((SPARSE_CNT_W'(run) <= sparse_last(node)) && (sparse_start(node, run) <= entry)) begin
        sparse_index = sparse_index + 1'b1;
      end
    end
  end

  // Count each group of bitmap bits
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUP_COUNT; group++) begin
      partial_q[group] <= GROUP_CNT_W'($countones(masked[group*GROUP+:GROUP]));
    end
    sparse_index_q <= sparse_index;
    sparse_q <= node_is_sparse(node);
  end

  // Add the groups
  always_comb begin
    total = '0;
    for (int group = 0; group < GROUP_COUNT; group++) begin
      total = total + SUM_W'(partial_q[group]);
    end
  end

  always_ff @(posedge clk) begin
    index <= sparse_q ? sparse_index_q : STRIDE'(total - 1'b1);
  end

endmodule
