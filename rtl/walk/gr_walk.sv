// Trie level stage

module gr_walk
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 0
) (
    input logic clk,
    input logic rst,
    gr_lookup_if.dst in,
    gr_lookup_if.src out,
    gr_pool_rd_if.walk rd
);

  // Popcount split
  localparam int unsigned PART_W = (FANOUT >= 16) ? 16 : FANOUT;
  localparam int unsigned PARTS = FANOUT / PART_W;
  localparam int unsigned PART_COUNT_W = $clog2(PART_W + 1);
  localparam int unsigned COUNT_W = $clog2(FANOUT + 1);

  // Leaf of length 0 with a zero target
  localparam run_t EMPTY_LEAF = '0;

  typedef struct packed {
    lookup_t token;
    logic    lookup;
  } stage_t;

  // Balanced adder trees
  function automatic logic [PART_COUNT_W-1:0] count_ones(input logic [PART_W-1:0] bits);
    logic [PART_COUNT_W-1:0] sums[PART_W];
    for (int index = 0; index < PART_W; index++) begin
      sums[index] = PART_COUNT_W'(bits[index]);
    end
    for (int width = PART_W; width > 1; width = width >> 1) begin
      for (int index = 0; index < (width >> 1); index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return sums[0];
  endfunction

  function automatic logic [COUNT_W-1:0] add_parts(input logic [PARTS-1:0][PART_COUNT_W-1:0] parts);
    logic [COUNT_W-1:0] sums[PARTS];
    for (int index = 0; index < PARTS; index++) begin
      sums[index] = COUNT_W'(parts[index]);
    end
    for (int width = PARTS; width > 1; width = width >> 1) begin
      for (int index = 0; index < (width >> 1); index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return sums[0];
  endfunction

  logic                                           issue_lookup;
  logic                                           issue_expire;
  logic      [      STRIDE-1:0]                   issue_slice;

  logic                                           c1_valid;
  stage_t                                         c1_stage;
  logic      [      STRIDE-1:0]                   c1_slice;

  logic                                           c2_valid;
  stage_t                                         c2_stage;
  logic      [      STRIDE-1:0]                   c2_slice;
  node_t                                          c2_node;
  root_ext_t                                      c2_root;
  logic      [      FANOUT-1:0]                   c2_bitmap;
  logic                                           c2_walk;
  logic                                           c2_dense;
  logic      [      FANOUT-1:0]                   c2_masked;
  logic      [       PARTS-1:0][PART_COUNT_W-1:0] c2_partial;
  logic      [SPARSE_CNT_W-1:0]                   c2_sparse_last;
  logic      [ SPARSE_RUNS-1:0]                   c2_sparse_hit;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [SPARSE_CNT_W-1:0]                   c2_sparse_index;
  /* verilator lint_on UNUSEDSIGNAL */
  run_t                                           c2_sparse_run;

  logic                                           c3_valid;
  stage_t                                         c3_stage;
  logic                                           c3_fetch;
  logic      [       PARTS-1:0][PART_COUNT_W-1:0] c3_partial;
  logic      [      RUN_AW-1:0]                   c3_base;
  logic      [      RUN_AW-1:0]                   c3_tail;
  logic      [     COUNT_W-1:0]                   c3_head_size;
  logic                                             c3_in_tail;
  logic      [     COUNT_W-1:0]                   c3_count;

  logic                                           c4_valid;
  stage_t                                         c4_stage;
  logic                                           c4_fetch;
  run_t                                           c4_run;
  logic                                           c4_last;

  logic                                           out_valid;
  lookup_t                                        out_token;

  // Issue the node read
  assign issue_slice = level_slice(in.token.dst, in.token.family, LEVEL);

  // A token still walking past its family's last level ends on an empty leaf
  if (LEVEL == 0) begin : g_root
    assign issue_lookup = 1'b1;
    assign issue_expire = 1'b0;
    assign rd.node_addr = NODE_AW'({in.token.family, in.token.vrf});
  end else begin : g_child
    assign issue_expire = !in.token.done && (LEVEL >= family_levels(in.token.family));
    assign issue_lookup = !in.token.done && !issue_expire;
    assign rd.node_addr = run_as_child(in.token.run);
  end

  assign rd.node_en = in.valid && issue_lookup;

  // Advance the valid bits
  always_ff @(posedge clk) begin
    if (rst) begin
      c1_valid  <= 1'b0;
      c2_valid  <= 1'b0;
      c3_valid  <= 1'b0;
      c4_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      c1_valid  <= in.valid;
      c2_valid  <= c1_valid;
      c3_valid  <= c2_valid;
      c4_valid  <= c3_valid;
      out_valid <= c4_valid;
    end
  end

  // Capture the token
  always_ff @(posedge clk) begin
    if (in.valid) begin
      c1_stage.token  <= in.token;
      c1_stage.lookup <= issue_lookup;
      c1_slice        <= issue_slice;
      if (issue_expire) begin
        c1_stage.token.done <= 1'b1;
        c1_stage.token.run  <= EMPTY_LEAF;
      end
    end
  end

  // Register the node word
  always_ff @(posedge clk) begin
    if (c1_valid) begin
      c2_stage <= c1_stage;
      c2_slice <= c1_slice;
    end
    if (c1_valid && c1_stage.lookup) begin
      c2_node <= rd.node_rdata;
    end
  end

  // Register the root extension at level 0 only
  if (LEVEL == 0) begin : g_root_ext
    always_ff @(posedge clk) begin
      if (c1_valid) begin
        c2_root <= rd.root_rdata;
      end
    end
  end else begin : g_no_root_ext
    assign c2_root = '{node_valid: 1'b1, dflt_valid: 1'b0, dflt_target: '0};
  end

  assign c2_walk   = c2_stage.lookup && c2_root.node_valid;
  assign c2_dense  = !node_is_sparse(c2_node);
  assign c2_bitmap = dense_bitmap(c2_node);

  // Mask the bitmap above the key slice
  always_comb begin
    for (int entry = 0; entry < FANOUT; entry++) begin
      c2_masked[entry] = c2_bitmap[entry] && (entry <= int'(c2_slice));
    end
  end

  // Count the first popcount part
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      c2_partial[part] = count_ones(c2_masked[part*PART_W+:PART_W]);
    end
  end

  // Compare the key slice with the sparse starts
  assign c2_sparse_last = sparse_last(c2_node);

  always_comb begin
    c2_sparse_hit[0] = 1'b1;
    for (int index = 1; index < SPARSE_RUNS; index++) begin
      c2_sparse_hit[index] = (index <= int'(c2_sparse_last)) &&
          (sparse_start(c2_node, index) <= c2_slice);
    end
  end

  // Select the highest run that starts at or below the slice
  always_comb begin
    c2_sparse_index = '0;
    c2_sparse_run   = sparse_run(c2_node, 0);
    for (int index = 1; index < SPARSE_RUNS; index++) begin
      if (c2_sparse_hit[index]) begin
        c2_sparse_index = SPARSE_CNT_W'(index);
        c2_sparse_run   = sparse_run(c2_node, index);
      end
    end
  end

  // Register the parts and the sparse run
  // The bases are taken one lower here, and the tail base also less the
  // head size, so the next cycle adds the raw count to either.
  always_ff @(posedge clk) begin
    if (c2_valid) begin
      c3_stage        <= c2_stage;
      c3_stage.lookup <= c2_walk;
      c3_fetch        <= c2_walk && c2_dense;
      c3_partial      <= c2_partial;
      c3_base         <= dense_head(c2_node) - RUN_AW'(1);
      c3_tail         <= dense_tail(c2_node) - RUN_AW'(1) -
          RUN_AW'(COUNT_W'(1) << dense_order(c2_node));
      c3_head_size    <= COUNT_W'(1) << dense_order(c2_node);
      if (LEVEL == 0) begin
        c3_stage.token.dflt_valid  <= c2_root.dflt_valid;
        c3_stage.token.dflt_target <= c2_root.dflt_target;
      end
      if (c2_stage.lookup && !c2_root.node_valid) begin
        c3_stage.token.done <= 1'b1;
        c3_stage.token.run  <= EMPTY_LEAF;
      end else if (c2_walk && !c2_dense) begin
        c3_stage.token.run <= c2_sparse_run;
      end
    end
  end

  // Add the parts, form the head and tail addresses, issue the run read
  // Run index count - 1 lies in the tail when it is at least the head size.
  assign c3_count    = add_parts(c3_partial);
  assign c3_in_tail  = (c3_count > c3_head_size);
  assign rd.run_en   = c3_valid && c3_fetch;
  assign rd.run_addr = c3_in_tail ? (c3_tail + RUN_AW'(c3_count)) : (c3_base + RUN_AW'(c3_count));

  // Wait for the run word
  always_ff @(posedge clk) begin
    if (c3_valid) begin
      c4_stage <= c3_stage;
      c4_fetch <= c3_fetch;
    end
  end

  // Decode the run word into the outgoing token
  // A child found at the family's last level has no node below it, so the
  // lookup ends there on an empty leaf.
  assign c4_run  = c4_fetch ? rd.run_rdata : c4_stage.token.run;
  assign c4_last = (LEVEL + 1 >= family_levels(c4_stage.token.family));

  always_ff @(posedge clk) begin
    if (c4_valid) begin
      out_token <= c4_stage.token;
      if (c4_stage.lookup) begin
        out_token.done <= !c4_run.child || c4_last;
        out_token.run  <= (c4_run.child && c4_last) ? EMPTY_LEAF : c4_run;
      end
    end
  end

  assign out.valid = out_valid;
  assign out.token = out_token;

endmodule
