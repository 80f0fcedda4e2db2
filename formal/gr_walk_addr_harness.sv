// Level stage run address proof

module gr_walk_addr_harness
  import gr_pkg::*;
#(
    parameter  int unsigned LEVEL      = 0,
    localparam int unsigned NODE_SLOTS = 1 << NODE_AW,
    localparam int unsigned RUN_WORDS  = 1 << RUN_AW
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       in_valid,
    input lookup_t                    in_token,
    input node_t     [NODE_SLOTS-1:0] node_table_in,
    input root_ext_t [NODE_SLOTS-1:0] root_table_in,
    input run_t      [ RUN_WORDS-1:0] run_table_in,
    input node_t                      node_noise,
    input root_ext_t                  root_noise,
    input run_t                       run_noise
);

  localparam int unsigned CYCLES = level_cycles(LEVEL);
  localparam int unsigned LAST_STAGE = CYCLES - 1;
  localparam int unsigned NODE_LAT = NODE_RD_LAT[LEVEL];
  localparam int unsigned RUN_LAT = RUN_RD_LAT[LEVEL];

  typedef enum logic [1:0] {
    READ_NONE,
    READ_HEAD,
    READ_TAIL,
    READ_SPARSE
  } read_kind_e;

  typedef struct packed {
    lookup_t    token;
    read_kind_e kind;
    logic       child_cut;
    logic       one_word_tail;
  } expect_t;

  logic started = 1'b0;

  gr_lookup_if in_if ();
  gr_lookup_if out_if ();
  gr_pool_rd_if rd_if ();

  node_t       [  NODE_SLOTS-1:0]              node_table;
  root_ext_t   [  NODE_SLOTS-1:0]              root_table;
  run_t        [   RUN_WORDS-1:0]              run_table;
  logic        [    NODE_LAT-1:0]              node_read_q;
  logic        [    NODE_LAT-1:0][NODE_AW-1:0] node_addr_q;
  logic        [     RUN_LAT-1:0]              run_read_q;
  logic        [     RUN_LAT-1:0][ RUN_AW-1:0] run_addr_q;
  logic                                        token_valid_q;
  lookup_t                                     token_q;

  expect_t                                     expect_now;
  logic        [      CYCLES-1:0]              expect_valid_q;
  expect_t                                     expect_q       [CYCLES];
  expect_t                        expect_out;
  node_t                          in_node;
  int unsigned                    in_index;

  // Key slice of this level, counted from the top bit of the family's address
  function automatic logic [STRIDE-1:0] key_slice(input logic [ADDR_W-1:0] dst, input logic family);
    int unsigned width;
    width = (family == FAMILY_V6) ? ADDR_W : V4_ADDR_W;
    if (width < STRIDE * (LEVEL + 1)) begin
      return '0;
    end
    return STRIDE'(dst >> (width - STRIDE * (LEVEL + 1)));
  endfunction

  function automatic int unsigned levels_of(input logic family);
    return (family == FAMILY_V6) ? LEVELS : V4_LEVELS;
  endfunction

  // Run index of a dense node, one less than the set bits up to the slice
  function automatic int unsigned dense_index(input node_t node, input logic [STRIDE-1:0] slice);
    int unsigned count;
    count = 0;
    for (int entry = 0; entry < FANOUT; entry++) begin
      if (entry <= int'(slice) && node[DENSE_BITMAP_LSB+entry]) begin
        count++;
      end
    end
    return count - 1;
  endfunction

  function automatic int unsigned head_words(input node_t node);
    return 1 << node[DENSE_ORDER_LSB+:ORDER_W];
  endfunction

  function automatic logic [RUN_AW-1:0] dense_address(input node_t node, input int unsigned index);
    int unsigned base;
    if (index < head_words(node)) begin
      base = node[DENSE_HEAD_LSB+:RUN_AW];
      return RUN_AW'(base + index);
    end
    base = node[DENSE_TAIL_LSB+:RUN_AW];
    return RUN_AW'(base + index - head_words(node));
  endfunction

  // Inline run whose start is the highest one at or below the slice
  function automatic run_t sparse_pick(input node_t node, input logic [STRIDE-1:0] slice);
    int unsigned last;
    int unsigned pick;
    last = node[SPARSE_LAST_LSB+:SPARSE_CNT_W];
    pick = 0;
    for (int index = 1; index < SPARSE_RUNS; index++) begin
      if (index <= last && node[SPARSE_START_LSB+(index-1)*STRIDE+:STRIDE] <= slice) begin
        pick = index;
      end
    end
    return node[SPARSE_RUN_LSB+pick*RUN_W+:RUN_W];
  endfunction

  // Node that a token reads at this level
  function automatic node_t node_of(input lookup_t token);
    if (LEVEL == 0) begin
      return node_table[{token.family, token.vrf}];
    end
    return node_table[token.run.payload[NODE_AW-1:0]];
  endfunction

  // Expected token as it leaves the stage
  function automatic expect_t walk_reference(input lookup_t token);
    expect_t                  result;
    root_ext_t                root;
    node_t                    node;
    logic                     walk;
    logic        [STRIDE-1:0] slice;
    int unsigned              index;
    run_t                     run;

    result = '{token: token, kind: READ_NONE, child_cut: 1'b0, one_word_tail: 1'b0};
    walk   = 1'b1;
    node   = node_of(token);
    run    = '0;

    if (LEVEL == 0) begin
      root = root_table[{token.family, token.vrf}];
      result.token.dflt_valid = root.dflt_valid;
      result.token.dflt_target = root.dflt_target;
      if (!root.node_valid) begin
        walk = 1'b0;
        result.token.done = 1'b1;
        result.token.run = '0;
      end
    end else begin
      if (token.done) begin
        walk = 1'b0;
      end else if (LEVEL >= levels_of(token.family)) begin
        walk = 1'b0;
        result.token.done = 1'b1;
        result.token.run = '0;
      end
    end

    if (walk) begin
      slice = key_slice(token.dst, token.family);
      if (node[NODE_FMT_BIT] == NODE_SPARSE) begin
        run = sparse_pick(node, slice);
        result.kind = READ_SPARSE;
      end else begin
        index = dense_index(node, slice);
        run = run_table[dense_address(node, index)];
        result.kind = (index < head_words(node)) ? READ_HEAD : READ_TAIL;
        result.one_word_tail = (index >= head_words(node)) &&
            (dense_index(node, STRIDE'(FANOUT - 1)) == head_words(node));
      end
      if (run.child && (LEVEL + 1 >= levels_of(token.family))) begin
        result.child_cut  = 1'b1;
        result.token.done = 1'b1;
        result.token.run  = '0;
      end else begin
        result.token.done = !run.child;
        result.token.run  = run;
      end
    end
    return result;
  endfunction

  gr_walk #(
      .LEVEL(LEVEL)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .in (in_if),
      .out(out_if),
      .rd (rd_if)
  );

  // Show each token one cycle ahead, as the previous stage does
  always_ff @(posedge clk) begin
    if (rst) begin
      token_valid_q <= 1'b0;
    end else begin
      token_valid_q <= in_valid;
    end
    token_q <= in_token;
  end

  assign in_if.ahead_valid = in_valid;
  assign in_if.ahead_token = in_token;

  // Present the node read as the previous stage does, in every copy
  for (genvar copy = 0; copy < NODE_READ_COPIES; copy++) begin : g_ahead_read
    if (copy < node_read_copies(LEVEL)) begin : g_used
      assign in_if.ahead_node_en[copy] = in_valid && !in_token.done &&
          (LEVEL < levels_of(in_token.family));
      assign in_if.ahead_node_addr[copy] = in_token.run.payload[NODE_AW-1:0];
    end else begin : g_tied
      assign in_if.ahead_node_en[copy]   = 1'b0;
      assign in_if.ahead_node_addr[copy] = '0;
    end
  end
  assign in_if.valid       = token_valid_q;
  assign in_if.token       = token_q;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Hold the pools constant from an arbitrary start
  always_ff @(posedge clk) begin
    node_table <= node_table_in;
    root_table <= root_table_in;
    run_table  <= run_table_in;
  end

  always_comb begin
    assume (node_table_in == node_table);
    assume (root_table_in == root_table);
    assume (run_table_in == run_table);
  end

  // Keep dense words in their defined range
  // Bit 0 of the bitmap is set and the head order is at most MAX_ORDER.
  always_comb begin
    for (int slot = 0; slot < NODE_SLOTS; slot++) begin
      if (node_table[slot][NODE_FMT_BIT] == NODE_DENSE) begin
        assume (node_table[slot][DENSE_BITMAP_LSB]);
        assume (node_table[slot][DENSE_ORDER_LSB+:ORDER_W] <= ORDER_W'(MAX_ORDER));
      end
    end
  end

  // Level 0 receives fresh tokens from the intake
  always_comb begin
    if (LEVEL == 0) begin
      assume (!in_token.done);
      assume (!token_q.done);
    end
  end

  // Answer reads after the pool latencies, with noise where no read was presented
  always_ff @(posedge clk) begin
    node_read_q <= NODE_LAT'({node_read_q, rd_if.node_en[0]});
    node_addr_q <= (NODE_LAT * NODE_AW)'({node_addr_q, rd_if.node_addr[0]});
    run_read_q  <= RUN_LAT'({run_read_q, rd_if.run_en[0]});
    run_addr_q  <= (RUN_LAT * RUN_AW)'({run_addr_q, rd_if.run_addr[0]});
  end

  assign rd_if.node_rdata =
      node_read_q[NODE_LAT-1] ? node_table[node_addr_q[NODE_LAT-1]] : node_noise;
  assign rd_if.root_rdata =
      node_read_q[NODE_LAT-1] ? root_table[node_addr_q[NODE_LAT-1]] : root_noise;
  assign rd_if.run_rdata = run_read_q[RUN_LAT-1] ? run_table[run_addr_q[RUN_LAT-1]] : run_noise;

  // Delay the reference by the stage depth
  assign expect_now = walk_reference(token_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LAST_STAGE-1:0], token_valid_q};
    end
    expect_q[0] <= expect_now;
    for (int stage = 1; stage < CYCLES; stage++) begin
      expect_q[stage] <= expect_q[stage-1];
    end
  end

  assign expect_out = expect_q[LAST_STAGE];

  // Compare every outgoing token
  always_comb begin
    if (started) begin
      token_valid : assert (out_if.valid == expect_valid_q[LAST_STAGE]);
      if (out_if.valid) begin
        token_done : assert (out_if.token.done == expect_out.token.done);
        token_run : assert (out_if.token.run == expect_out.token.run);
        token_default : assert (out_if.token.dflt_valid == expect_out.token.dflt_valid);
        token_target : assert (out_if.token.dflt_target == expect_out.token.dflt_target);
        token_whole : assert (out_if.token == expect_out.token);
      end
    end
  end

  // Cross-check the package address helper
  assign in_node  = node_of(token_q);
  assign in_index = dense_index(in_node, key_slice(token_q.dst, token_q.family));

  always_comb begin
    if (started && token_valid_q &&
        (expect_now.kind == READ_HEAD || expect_now.kind == READ_TAIL)) begin
      package_run_addr :
      assert (dense_run_addr(in_node, STRIDE'(in_index)) == dense_address(in_node, in_index));
    end
  end

`ifdef GR_COVER
  logic       out_valid_q;
  read_kind_e out_kind_q;

  always_ff @(posedge clk) begin
    out_valid_q <= out_if.valid && started;
    out_kind_q  <= expect_out.kind;
  end

  // Reach each kind of read, and a tail read right behind a head read
  always_comb begin
    if (started && out_if.valid) begin
      head_read : cover (expect_out.kind == READ_HEAD);
      tail_read : cover (expect_out.kind == READ_TAIL);
      one_word_tail_read : cover (expect_out.one_word_tail);
      sparse_read : cover (expect_out.kind == READ_SPARSE);
      child_at_last_level : cover (expect_out.child_cut);
      tail_after_head :
      cover (expect_out.kind == READ_TAIL && out_valid_q && out_kind_q == READ_HEAD);
    end
  end
`endif

endmodule
