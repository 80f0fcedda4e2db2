// Trie level testbench

module tb_walk;
  import gr_pkg::*;
  import tb_walk_pkg::*;

  localparam int unsigned SOLO_LEVEL = (V4_LEVELS < LEVELS) ? V4_LEVELS : LEVELS - 1;
  localparam int unsigned SOLO_PORT = LEVELS;
  localparam int unsigned CHAIN_CYCLES = WALK_CYCLES;
  localparam int unsigned SOLO_CYCLES = level_cycles(SOLO_LEVEL);
`ifndef GR_FORMAL_CFG
  // Fixed lookup latency of the full-size build
  localparam int unsigned PLAN_LATENCY = 86;
`endif
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int unsigned ROOT_COUNT = (ROOT_SPACE < 16) ? ROOT_SPACE : 16;

  typedef struct {
    lookup_t token;
    longint  cycle;
  } expect_t;

  logic   clk;
  logic   rst;
  longint cycle;

  gr_lookup_if chain_if[LEVELS+1] ();
  gr_pool_rd_if chain_rd_if[LEVELS] ();
  gr_lookup_if solo_in_if ();
  gr_lookup_if solo_out_if ();
  gr_pool_rd_if solo_rd_if ();

  logic [LEVELS:0] port_valid;
  lookup_t port_token[LEVELS+1];

  expect_t expect_queue[LEVELS+1][$];
  int unsigned ended_at[LEVELS];
  int unsigned passed = 0;
  int unsigned failed = 0;

  // Token for the lone level, shown one cycle ahead
  bit solo_next_valid = 1'b0;
  lookup_t solo_next_token;

  // Chained levels of one lane
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    gr_walk #(
        .LEVEL(level)
    ) u_walk (
        .clk(clk),
        .rst(rst),
        .in (chain_if[level]),
        .out(chain_if[level+1]),
        .rd (chain_rd_if[level])
    );

    tb_walk_pool #(
        .LEVEL(level)
    ) u_pool (
        .clk(clk),
        .rd (chain_rd_if[level])
    );

    assign port_valid[level] = chain_if[level+1].valid;
    assign port_token[level] = chain_if[level+1].token;
  end

  // One level alone, driven with arbitrary tokens over hashed pools
  gr_walk #(
      .LEVEL(SOLO_LEVEL)
  ) u_solo (
      .clk(clk),
      .rst(rst),
      .in (solo_in_if),
      .out(solo_out_if),
      .rd (solo_rd_if)
  );

  tb_walk_pool #(
      .LEVEL(SOLO_LEVEL),
      .SYNTHETIC(1'b1)
  ) u_solo_pool (
      .clk(clk),
      .rd (solo_rd_if)
  );

  assign port_valid[SOLO_PORT] = solo_out_if.valid;
  assign port_token[SOLO_PORT] = solo_out_if.token;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever begin
      #1 clk = !clk;
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Compare one output port against its queue
  task automatic check_port(input int unsigned port);
    expect_t head;
    bit due;
    while (expect_queue[port].size() != 0 && expect_queue[port][0].cycle < cycle) begin
      head = expect_queue[port].pop_front();
      $display("ERROR: port %0d missed a token due at cycle %0d", port, head.cycle);
      failed++;
    end
    due = expect_queue[port].size() != 0 && expect_queue[port][0].cycle == cycle;
    if (port_valid[port] && !due) begin
      $display("ERROR: port %0d presented an unexpected token at cycle %0d", port, cycle);
      failed++;
    end else if (!port_valid[port] && due) begin
      head = expect_queue[port].pop_front();
      $display("ERROR: port %0d missed a token due at cycle %0d", port, head.cycle);
      failed++;
    end else if (due) begin
      head = expect_queue[port].pop_front();
      if (port_token[port] != head.token) begin
        $display("ERROR: port %0d mismatch at cycle %0d", port, cycle);
        $display("  got      done %0d run %h dflt %0d/%h", port_token[port].done,
                 port_token[port].run, port_token[port].dflt_valid, port_token[port].dflt_target);
        $display("  expected done %0d run %h dflt %0d/%h", head.token.done, head.token.run,
                 head.token.dflt_valid, head.token.dflt_target);
        $display("  family %0d vrf %0h dst %h", head.token.family, head.token.vrf, head.token.dst);
        failed++;
      end else if (port == LEVELS - 1 || port == SOLO_PORT) begin
        passed++;
      end
    end
  endtask

  // Expected tokens of every chained level
  task automatic expect_chain(input lookup_t token);
    lookup_t result;
    bit ended;
    result = token;
    ended  = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      result = model_level(result, level, 1'b0);
      if (result.done && !ended) begin
        ended_at[level]++;
        ended = 1'b1;
      end
      expect_queue[level].push_back('{token: result,
                                    cycle: cycle + 64'(level_start(level + 1))});
    end
  endtask

  // Node read that the stage above presents for a token, one copy per cluster
  task automatic show_solo_read(input bit valid, input bit done, input logic family, input run_t run);
    for (int copy = 0; copy < NODE_READ_COPIES; copy++) begin
      if (copy < node_read_copies(SOLO_LEVEL)) begin
        solo_in_if.ahead_node_en[copy] = valid && !done && (SOLO_LEVEL < family_levels(family));
        solo_in_if.ahead_node_addr[copy] = run_as_child(run);
      end else begin
        solo_in_if.ahead_node_en[copy]   = 1'b0;
        solo_in_if.ahead_node_addr[copy] = '0;
      end
    end
  endtask

  function automatic lookup_t solo_token();
    lookup_t token;
    token = random_token();
    if (chance(30)) begin
      token.done = 1'b1;
    end else begin
      token.done = 1'b0;
      token.run  = make_child(random_below(NODE_SPACE));
    end
    return token;
  endfunction

  // Drive the inputs of the current cycle
  task automatic drive(input bit chain_valid, input bit solo_valid);
    lookup_t chain_token;
    lookup_t token;
    if (chance(85)) begin
      chain_token = guided_token(roots[random_below(roots.size())]);
    end else begin
      root_key_t root;
      root = roots[random_below(roots.size())];
      chain_token = random_token();
      chain_token.family = root.family;
      chain_token.vrf = root.vrf;
    end
    chain_if[0].valid = chain_valid;
    chain_if[0].token = chain_token;
    if (chain_valid) begin
      expect_chain(chain_token);
    end
    solo_in_if.valid = solo_next_valid;
    solo_in_if.token = solo_next_token;
    if (solo_next_valid) begin
      expect_queue[SOLO_PORT].push_back('{token: model_level(solo_next_token, SOLO_LEVEL, 1'b1),
                                        cycle: cycle + 64'(SOLO_CYCLES)});
    end
    token = solo_token();
    solo_next_valid = solo_valid;
    solo_next_token = token;
    solo_in_if.ahead_valid = solo_valid;
    solo_in_if.ahead_token = token;
    show_solo_read(solo_valid, token.done, token.family, token.run);
  endtask

  // Check the outputs, then drive the next inputs
  task automatic tick(input bit chain_valid, input bit solo_valid);
    @(negedge clk);
    if (!rst) begin
      for (int port = 0; port <= LEVELS; port++) begin
        check_port(port);
      end
    end
    drive(chain_valid, solo_valid);
  endtask

  // Reset with tokens in flight, then look up in the first free cycle
  task automatic reset_pipeline(input int unsigned cycles);
    @(negedge clk);
    for (int port = 0; port <= LEVELS; port++) begin
      check_port(port);
      expect_queue[port].delete();
    end
    rst = 1'b1;
    chain_if[0].valid = 1'b0;
    solo_in_if.valid = 1'b0;
    solo_in_if.ahead_valid = 1'b0;
    show_solo_read(1'b0, 1'b0, FAMILY_V4, '0);
    solo_next_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
    end
    rst   = 1'b0;
    armed = 1'b1;
    drive(1'b1, 1'b1);
  endtask

  initial begin
    int unsigned seed;
    int unsigned lookups;
    int unsigned issued;
    int unsigned resets;

    rst = 1'b1;
    chain_if[0].valid = 1'b0;
    chain_if[0].ahead_valid = 1'b0;
    chain_if[0].ahead_token = '0;
    chain_if[0].ahead_node_en = '0;
    chain_if[0].ahead_node_addr = '0;
    solo_in_if.valid = 1'b0;
    solo_in_if.ahead_valid = 1'b0;
    solo_in_if.ahead_token = '0;
    show_solo_read(1'b0, 1'b0, FAMILY_V4, '0);
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("lookups=%d", lookups)) begin
      lookups = 8000;
    end
    void'($urandom(seed));
    synthetic_seed = mix(seed);
    $display("tb_walk: seed %0d, %0d lookups, %0d levels, stride %0d", seed, lookups, LEVELS,
             STRIDE);
    for (int level = 0; level < LEVELS; level++) begin
      $display("tb_walk: level %0d reads nodes in %0d and runs in %0d cycles, stage of %0d cycles",
               level, NODE_RD_LAT[level], RUN_RD_LAT[level], level_cycles(level));
      if (level_cycles(level) < LEVEL_CYCLES_MIN) begin
        $display("ERROR: level %0d is shorter than %0d cycles", level, LEVEL_CYCLES_MIN);
        failed++;
      end
    end
`ifndef GR_FORMAL_CFG
    if (LATENCY != PLAN_LATENCY || WALK_CYCLES != LEVELS * LEVEL_CYCLES_MIN) begin
      $display("ERROR: lookup latency %0d with %0d walk cycles, expected %0d", LATENCY,
               WALK_CYCLES, PLAN_LATENCY);
      failed++;
    end
`endif

    // Build the tries
    node_budget = (NODE_SPACE < 200) ? NODE_SPACE : 200;
    while (roots.size() < ROOT_COUNT) begin
      logic family;
      logic [VRF_W-1:0] vrf;
      family = roots.size() % 2 == 0;
      vrf = VRF_W'(random_below(1 << VRF_W));
      if (!root_mem.exists(root_addr(family, vrf))) begin
        // Leave the first root without a node
        build_root(family, vrf, roots.size() != 0 && chance(85));
      end
    end
    for (int level = 0; level < LEVELS; level++) begin
      $display("tb_walk: level %0d holds %0d nodes and %0d run words", level,
               node_mem[level].size(), run_mem[level].size());
    end

    // Come out of reset with a lookup in the first cycle
    repeat (3) begin
      @(negedge clk);
    end
    reset_pipeline(4);

    // Back-to-back, then random gaps, with a reset in each part
    resets = 0;
    issued = 1;
    while (issued < lookups) begin
      bit dense_traffic;
      bit chain_valid;
      dense_traffic = issued < lookups / 2;
      if ((resets == 0 && issued >= lookups / 4) || (resets == 1 && issued >= 3 * lookups / 4)) begin
        resets++;
        $display("tb_walk: reset with the pipeline busy at lookup %0d", issued);
        reset_pipeline(1 + random_below(4));
        issued++;
        continue;
      end
      chain_valid = dense_traffic || chance(60);
      tick(chain_valid, dense_traffic || chance(50));
      if (chain_valid) begin
        issued++;

        // Let the lone level drain, then give its pools new contents
        if (issued % 200 == 0) begin
          repeat (SOLO_CYCLES + 2) begin
            tick(1'b1, 1'b0);
            issued++;
          end
          synthetic_seed = mix(synthetic_seed + 1);
        end
        if (issued % 1000 == 0) begin
          $display("tb_walk: %0d lookups issued, %0d passed, %0d failed", issued, passed, failed);
        end
      end
    end

    // Drain
    repeat (CHAIN_CYCLES + 4) begin
      tick(1'b0, 1'b0);
    end
    for (int port = 0; port <= LEVELS; port++) begin
      if (expect_queue[port].size() != 0) begin
        $display("ERROR: port %0d still expects %0d tokens", port, expect_queue[port].size());
        failed += expect_queue[port].size();
      end
    end
    failed += unmapped_reads;

    // Report what the stimulus reached
    for (int level = 0; level < LEVELS; level++) begin
      $display("tb_walk: %0d lookups found their leaf at level %0d", ended_at[level], level);
    end
    $display("tb_walk: %0d dense and %0d sparse node visits", seen_dense, seen_sparse);
    $display("tb_walk: %0d empty roots, %0d empty leaves, %0d early hits passed on",
             seen_empty_root, seen_empty_leaf, seen_early_hit);
    $display("tb_walk: %0d children at a last level, %0d tokens past their last level",
             seen_child_at_last, seen_expired);
    if (seen_dense == 0 || seen_sparse == 0 || seen_empty_root == 0 || seen_empty_leaf == 0 ||
        seen_early_hit == 0 || seen_child_at_last == 0 || seen_expired == 0 ||
        ended_at[LEVELS-1] == 0 || ended_at[V4_LEVELS-1] == 0 || resets != 2) begin
      $display("ERROR: the stimulus missed a case");
      failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
