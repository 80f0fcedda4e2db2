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

  // Stage timing from the pool latencies
  // Register k of the token pipeline holds the token in cycle k + 1. The
  // first popcount part is taken in cycle PART and the run word arrives in
  // cycle CYCLES - 1.
  localparam int unsigned CYCLES = level_cycles(LEVEL);
  localparam int unsigned PART = part_cycle(LEVEL);
  localparam int unsigned NODE_ARRIVE = node_arrive(LEVEL);
  localparam int unsigned NODE_PAD = node_pad(LEVEL);
  localparam int unsigned LAST = CYCLES - 2;

  // Lane read copies
  localparam int unsigned NODE_COPIES = node_read_copies(LEVEL);
  localparam int unsigned RUN_COPIES = run_read_copies(LEVEL);
  localparam int unsigned NEXT_COPIES = next_node_read_copies(LEVEL);

  // Operands of the run address, registered between the popcount parts
  typedef struct packed {
    logic [PARTS-1:0][PART_COUNT_W-1:0] partial;
    logic [RUN_AW-1:0]                  base;
    logic [RUN_AW-1:0]                  tail;
    logic [COUNT_W-1:0]                 head_size;
  } operands_t;

  typedef struct packed {
    lookup_t token;
    logic    lookup;
    logic    fetch;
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

  // Add the parts and pick the head or tail address
  // Run index count - 1 lies in the tail when it is at least the head size.
  function automatic logic [RUN_AW-1:0] run_address(input operands_t operands);
    logic [COUNT_W-1:0] count;
    count = add_parts(operands.partial);
    if (count > operands.head_size) begin
      return operands.tail + RUN_AW'(count);
    end
    return operands.base + RUN_AW'(count);
  endfunction

  logic                                           issue_lookup;
  logic                                           issue_expire;
  logic      [      STRIDE-1:0]                   issue_slice;
  stage_t                                         issue_stage;

  logic      [        LAST:0]                     stage_valid;
  stage_t    [        LAST:0]                     stage_q;
  // Read by the pad registers only, where the stage has any
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [        PART-1:0]                   walk_at;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        PART-1:0][      STRIDE-1:0] slice_q;

  logic                                           c2_valid;
  stage_t                                         c2_stage;
  stage_t                                         c2_next;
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

  operands_t                                      c2_operands;

  logic                                           c4_valid;
  stage_t                                         c4_stage;
  run_t                                           c4_run;
  logic                                           c4_last;
  lookup_t                                        c4_token;

  logic                                           out_valid;
  lookup_t                                        out_token;

  // Classify the token
  // A token still walking past its family's last level ends on an empty leaf.
  assign issue_slice = level_slice(in.token.dst, in.token.family, LEVEL);

  if (LEVEL == 0) begin : g_root
    assign issue_lookup = 1'b1;
    assign issue_expire = 1'b0;
  end else begin : g_child
    assign issue_expire = !in.token.done && (LEVEL >= family_levels(in.token.family));
    assign issue_lookup = !in.token.done && !issue_expire;
  end

  always_comb begin
    issue_stage = '{token: in.token, lookup: issue_lookup, fetch: 1'b0};
    if (issue_expire) begin
      issue_stage.token.done = 1'b1;
      issue_stage.token.run  = EMPTY_LEAF;
    end
  end

  // Issue the node read
  // Level 0 reads its root entry with the token. The levels below take the
  // request from the previous stage one cycle early, so the node word
  // arrives without an extra cycle for the deeper read tree.
  if (LEVEL == 0) begin : g_root_read
    // The intake has no next token
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ahead;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_ahead = ^{in.ahead_valid, in.ahead_token, in.ahead_node_en, in.ahead_node_addr};

    // The intake gives a single request, so every copy of the root read shares it
    for (genvar copy = 0; copy < NODE_READ_COPIES; copy++) begin : g_copy
      if (copy < NODE_COPIES) begin : g_used
        assign rd.node_en[copy]   = in.valid;
        assign rd.node_addr[copy] = NODE_AW'({in.token.family, in.token.vrf});
      end else begin : g_tied
        assign rd.node_en[copy]   = 1'b0;
        assign rd.node_addr[copy] = '0;
      end
    end
  end else begin : g_child_read
    // The previous stage forms the request from its own run read
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ahead;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_ahead = ^{in.ahead_valid, in.ahead_token, in.ahead_node_en, in.ahead_node_addr};

    for (genvar copy = 0; copy < NODE_READ_COPIES; copy++) begin : g_copy
      if (copy < NODE_COPIES) begin : g_used
        assign rd.node_en[copy]   = in.ahead_node_en[copy];
        assign rd.node_addr[copy] = in.ahead_node_addr[copy];
      end else begin : g_tied
        assign rd.node_en[copy]   = 1'b0;
        assign rd.node_addr[copy] = '0;
      end
    end
  end

  // Advance the valid bits
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[LAST-1:0], in.valid};
      out_valid   <= c4_valid;
    end
  end

  // Advance the tokens, updating them after the popcount part
  always_ff @(posedge clk) begin
    if (in.valid) begin
      stage_q[0] <= issue_stage;
    end
    for (int stage = 1; stage <= LAST; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_q[stage] <= (stage == PART) ? c2_next : stage_q[stage-1];
      end
    end
  end

  // Carry the key slice to the popcount
  always_ff @(posedge clk) begin
    if (in.valid) begin
      slice_q[0] <= issue_slice;
    end
    for (int stage = 1; stage < PART; stage++) begin
      if (stage_valid[stage-1]) begin
        slice_q[stage] <= slice_q[stage-1];
      end
    end
  end

  // Mark the cycles that hold a walking token
  assign walk_at[0] = in.valid && issue_lookup;

  for (genvar cycle = 1; cycle < PART; cycle++) begin : g_walk_at
    assign walk_at[cycle] = stage_valid[cycle-1] && stage_q[cycle-1].lookup;
  end

  assign c2_valid = stage_valid[PART-1];
  assign c2_stage = stage_q[PART-1];
  assign c2_slice = slice_q[PART-1];

  // Take the node word as it arrives, or hold it where the stage has spare cycles
  if (NODE_PAD == 0) begin : g_node_direct
    assign c2_node = rd.node_rdata;
  end else begin : g_node_pad
    node_t [NODE_PAD-1:0] node_q;

    always_ff @(posedge clk) begin
      if (walk_at[NODE_ARRIVE]) begin
        node_q[0] <= rd.node_rdata;
      end
      for (int pad = 1; pad < NODE_PAD; pad++) begin
        if (walk_at[NODE_ARRIVE+pad]) begin
          node_q[pad] <= node_q[pad-1];
        end
      end
    end

    assign c2_node = node_q[NODE_PAD-1];
  end

  // Take the root extension at level 0 only
  if (LEVEL != 0) begin : g_no_root_ext
    assign c2_root = '{node_valid: 1'b1, dflt_valid: 1'b0, dflt_target: '0};
  end else if (NODE_PAD == 0) begin : g_root_direct
    assign c2_root = rd.root_rdata;
  end else begin : g_root_pad
    root_ext_t [NODE_PAD-1:0] root_q;

    always_ff @(posedge clk) begin
      if (walk_at[NODE_ARRIVE]) begin
        root_q[0] <= rd.root_rdata;
      end
      for (int pad = 1; pad < NODE_PAD; pad++) begin
        if (walk_at[NODE_ARRIVE+pad]) begin
          root_q[pad] <= root_q[pad-1];
        end
      end
    end

    assign c2_root = root_q[NODE_PAD-1];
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

  // Update the token with the root entry or the sparse run
  always_comb begin
    c2_next        = c2_stage;
    c2_next.lookup = c2_walk;
    c2_next.fetch  = c2_walk && c2_dense;
    if (LEVEL == 0) begin
      c2_next.token.dflt_valid  = c2_root.dflt_valid;
      c2_next.token.dflt_target = c2_root.dflt_target;
    end
    if (c2_stage.lookup && !c2_root.node_valid) begin
      c2_next.token.done = 1'b1;
      c2_next.token.run  = EMPTY_LEAF;
    end else if (c2_walk && !c2_dense) begin
      c2_next.token.run = c2_sparse_run;
    end
  end

  // Gather the run address operands
  // The bases are taken one lower here, and the tail base also less the
  // head size, so the next cycle adds the raw count to either.
  assign c2_operands = '{
          partial: c2_partial,
          base: dense_head(c2_node) - RUN_AW'(1),
          tail: dense_tail(c2_node) - RUN_AW'(1) - RUN_AW'(COUNT_W'(1) << dense_order(c2_node)),
          head_size: COUNT_W'(1) << dense_order(c2_node)
      };

  // Issue the run read
  if (RUN_COPIES == 1) begin : g_run_single
    operands_t c3_operands;

    always_ff @(posedge clk) begin
      if (c2_valid) begin
        c3_operands <= c2_operands;
      end
    end

    assign rd.run_en[0]   = stage_valid[PART] && stage_q[PART].fetch;
    assign rd.run_addr[0] = run_address(c3_operands);
  end else begin : g_run_copies
    // Register the operands once per copy
    // Each copy adds its own sum for the tile groups of one cluster, so the
    // cluster level costs no cycle. The operand copies load in every cycle,
    // so they need no enable net and agree from the first clock edge. Only
    // the request flag is qualified by the token. Without the keep,
    // synthesis would merge the copies back into one register.
    for (genvar copy = 0; copy < RUN_COPIES; copy++) begin : g_copy
      (* keep *) logic      request_q;
      (* keep *) operands_t operands_q;

      (* keep *) always_ff @(posedge clk) begin
        if (rst) begin
          request_q <= 1'b0;
        end else begin
          request_q <= c2_valid && c2_next.fetch;
        end
      end

      (* keep *) always_ff @(posedge clk) begin
        operands_q <= c2_operands;
      end

      assign rd.run_en[copy]   = request_q;
      assign rd.run_addr[copy] = run_address(operands_q);
    end
  end

  for (genvar copy = RUN_COPIES; copy < RUN_READ_COPIES; copy++) begin : g_run_tied
    assign rd.run_en[copy]   = 1'b0;
    assign rd.run_addr[copy] = '0;
  end

  // Decode the run word into the outgoing token
  // A child found at the family's last level has no node below it, so the
  // lookup ends there on an empty leaf.
  assign c4_valid = stage_valid[LAST];
  assign c4_stage = stage_q[LAST];
  assign c4_run   = c4_stage.fetch ? rd.run_rdata : c4_stage.token.run;
  assign c4_last  = (LEVEL + 1 >= family_levels(c4_stage.token.family));

  always_comb begin
    c4_token = c4_stage.token;
    if (c4_stage.lookup) begin
      c4_token.done = !c4_run.child || c4_last;
      c4_token.run  = (c4_run.child && c4_last) ? EMPTY_LEAF : c4_run;
    end
  end

  always_ff @(posedge clk) begin
    if (c4_valid) begin
      out_token <= c4_token;
    end
  end

  assign out.valid       = out_valid;
  assign out.token       = out_token;
  assign out.ahead_valid = c4_valid;
  assign out.ahead_token = c4_token;

  // Request the next level's node
  if (NEXT_COPIES == 1) begin : g_next_single
    assign out.ahead_node_en[0]   = c4_valid && !c4_token.done && !c4_last;
    assign out.ahead_node_addr[0] = run_as_child(c4_token.run);
  end else begin : g_next_copies
    // Repeat the run select and the child decode once per copy
    // The run word then fans out to a few selects, and each select drives
    // the tile groups of one cluster of the next level. Each copy has its
    // own fetch flag, so that no select net spans the copies. Each flag
    // loads the next value of the token's flag in every cycle, so it equals
    // that flag from the first clock edge on, also before this stage has
    // been reset.
    for (genvar copy = 0; copy < NEXT_COPIES; copy++) begin : g_copy
      (* keep *) logic               fetch_q;
      (* keep *) run_t               run_word;
      (* keep *) run_t               next_run;
      (* keep *) logic               done;
      (* keep *) logic               request;
      (* keep *) logic [NODE_AW-1:0] address;

      (* keep *) always_ff @(posedge clk) begin
        fetch_q <= stage_valid[LAST-1] ? stage_q[LAST-1].fetch : c4_stage.fetch;
      end

      (* keep *) always_comb begin
        run_word = fetch_q ? rd.run_rdata : c4_stage.token.run;
        done     = c4_stage.token.done;
        next_run = c4_stage.token.run;
        if (c4_stage.lookup) begin
          done     = !run_word.child || c4_last;
          next_run = (run_word.child && c4_last) ? EMPTY_LEAF : run_word;
        end
        request = c4_valid && !done && !c4_last;
        address = run_as_child(next_run);
      end

      assign out.ahead_node_en[copy]   = request;
      assign out.ahead_node_addr[copy] = address;
    end
  end

  for (genvar copy = NEXT_COPIES; copy < NODE_READ_COPIES; copy++) begin : g_next_tied
    assign out.ahead_node_en[copy]   = 1'b0;
    assign out.ahead_node_addr[copy] = '0;
  end

endmodule
