// Pool testbench, root level and one node level

module tb_gr_pool;
  import gr_pkg::*;

  bit running = 1'b1;

  localparam int unsigned SEED = 32'h51a7_e00d;
  localparam int unsigned POOLS = 2;
  localparam int unsigned WINDOW = 512;
  localparam int unsigned INIT_LIMIT = ROOTS + 100;

  /* verilator lint_off PROCASSINIT */
  logic                    clk = 1'b0;
  logic                    rst = 1'b1;
  int unsigned             cycle = 0;
  /* verilator lint_on PROCASSINIT */

  int unsigned             passed = 0;
  int unsigned             failed = 0;
  bit                      traffic = 1'b0;
  logic        [POOLS-1:0] init_done;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Clock, stopped at the end so that the run finishes on the verdict line
  initial begin
    while (running) #1 clk = ~clk;
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    localparam int unsigned LEVEL = pool;
    localparam bit IS_ROOT = (LEVEL == 0);
    localparam int unsigned NODES = IS_ROOT ? ROOTS : NODE_DEPTH[LEVEL];
    localparam int unsigned RUNS = RUN_DEPTH[LEVEL];
    localparam int unsigned ROWS = RUNS / RUN_BANKS;
    localparam int unsigned NODE_LAT = NODE_RD_LAT[LEVEL];
    localparam int unsigned NODE_CTL_LAT = NODE_CTL_RD_LAT[LEVEL];
    localparam int unsigned RUN_LAT = RUN_RD_LAT[LEVEL];
    localparam int unsigned RUN_CTL_LAT = RUN_CTL_RD_LAT[LEVEL];
    localparam int unsigned HISTORY =
        max_lat(max_lat(NODE_LAT, NODE_CTL_LAT), max_lat(RUN_LAT, RUN_CTL_LAT)) + 1;

    // Steps by which a lane copy sees a write later than the control copy
    // A lane read below the write latency samples its array before the
    // writes of the same cycle arrive there.
    localparam int unsigned NODE_LAG = (NODE_WR_LAT[LEVEL] > NODE_LAT) ? NODE_WR_LAT[LEVEL] - NODE_LAT : 0;
    localparam int unsigned RUN_LAG = (RUN_WR_LAT[LEVEL] > RUN_LAT) ? RUN_WR_LAT[LEVEL] - RUN_LAT : 0;

    typedef struct packed {
      root_ext_t ext;
      node_t     node;
    } entry_t;

    typedef struct {
      bit     valid;
      bit     known;
      entry_t entry;
    } node_check_t;

    typedef struct {
      bit   valid;
      bit   known;
      run_t word;
    } run_check_t;

    gr_pool_rd_if rd_if[LANES] ();
    gr_pool_ctl_if ctl_if ();

    gr_pool #(
        .LEVEL(LEVEL)
    ) u_pool (
        .clk      (clk),
        .rst      (rst),
        .rd0      (rd_if[0]),
        .rd1      (rd_if[1]),
        .ctl      (ctl_if),
        .init_done(init_done[pool])
    );

    typedef struct {
      node_check_t lane_node[LANES];
      run_check_t  lane_run[LANES];
      node_check_t ctl_node;
      run_check_t  ctl_run[RUN_BANKS];
    } reads_t;

    typedef struct {
      int          due;
      bit          forget;
      int unsigned index;
      entry_t      entry;
    } node_landing_t;

    typedef struct {
      int          due;
      bit          forget;
      int unsigned addr;
      run_t        word;
    } run_landing_t;

    typedef struct {
      int          step;
      int unsigned index;
    } node_write_t;

    typedef struct {
      int                   step;
      int unsigned          row;
      logic [RUN_BANKS-1:0] mask;
    } run_write_t;

    // Reference contents, only entries that were written or swept
    // The lane models take each write when the lane copies can first see it.
    entry_t        node_model     [int unsigned];
    run_t          run_model      [int unsigned];
    entry_t        lane_node_model[int unsigned];
    run_t          lane_run_model [int unsigned];
    node_landing_t node_landing   [$];
    run_landing_t  run_landing    [$];
    int            step;

    // Reads in flight, index j issued j + 1 edges ago
    // A read of latency L issued at edge c answers in cycle c + L, which is
    // seen at edge c + L + 1.
    reads_t past[HISTORY];

    // Writes still in the input stages, lost if reset is high before they land
    node_write_t recent_node[$];
    run_write_t  recent_run [$];

    function automatic int unsigned pick_index(input int unsigned depth);
      return $urandom_range(WINDOW - 1) % depth;
    endfunction

    function automatic node_check_t expect_node(input int unsigned index, input bit valid);
      node_check_t result;
      result.valid = valid;
      result.known = node_model.exists(index);
      result.entry = result.known ? node_model[index] : '0;
      return result;
    endfunction

    function automatic run_check_t expect_run(input int unsigned addr, input bit valid);
      run_check_t result;
      result.valid = valid;
      result.known = run_model.exists(addr);
      result.word  = result.known ? run_model[addr] : '0;
      return result;
    endfunction

    function automatic node_check_t expect_lane_node(input int unsigned index, input bit valid);
      node_check_t result;
      result.valid = valid;
      result.known = lane_node_model.exists(index);
      result.entry = result.known ? lane_node_model[index] : '0;
      return result;
    endfunction

    function automatic run_check_t expect_lane_run(input int unsigned addr, input bit valid);
      run_check_t result;
      result.valid = valid;
      result.known = lane_run_model.exists(addr);
      result.word  = result.known ? lane_run_model[addr] : '0;
      return result;
    endfunction

    // Forget a write that reset stopped, also where the lane copies still wait for it
    function automatic void forget_node(input int unsigned index);
      node_model.delete(index);
      lane_node_model.delete(index);
      for (int slot = 0; slot < node_landing.size(); slot++) begin
        if (node_landing[slot].index == index) begin
          node_landing[slot].forget = 1'b1;
        end
      end
    endfunction

    function automatic void forget_run(input int unsigned addr);
      run_model.delete(addr);
      lane_run_model.delete(addr);
      for (int slot = 0; slot < run_landing.size(); slot++) begin
        if (run_landing[slot].addr == addr) begin
          run_landing[slot].forget = 1'b1;
        end
      end
    endfunction

    // Apply the writes that the lane copies see from this step on
    function automatic void land_lane_writes();
      while (node_landing.size() != 0 && node_landing[0].due <= step) begin
        node_landing_t landing;
        landing = node_landing.pop_front();
        if (landing.forget) begin
          lane_node_model.delete(landing.index);
        end else begin
          lane_node_model[landing.index] = landing.entry;
        end
      end
      while (run_landing.size() != 0 && run_landing[0].due <= step) begin
        run_landing_t landing;
        landing = run_landing.pop_front();
        if (landing.forget) begin
          lane_run_model.delete(landing.addr);
        end else begin
          lane_run_model[landing.addr] = landing.word;
        end
      end
    endfunction

    function automatic reads_t no_reads();
      reads_t reads;
      for (int lane = 0; lane < LANES; lane++) begin
        reads.lane_node[lane] = expect_node(0, 1'b0);
        reads.lane_run[lane]  = expect_run(0, 1'b0);
      end
      reads.ctl_node = expect_node(0, 1'b0);
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        reads.ctl_run[bank] = expect_run(0, 1'b0);
      end
      return reads;
    endfunction

    function automatic entry_t random_entry();
      entry_t entry;
      logic [$bits(entry_t)-1:0] bits;
      for (int word = 0; word < ($bits(entry_t) + 31) / 32; word++) begin
        bits[word*32+:32] = $urandom;
      end
      entry = entry_t'(bits);
      if (!IS_ROOT) begin
        entry.ext = '0;
      end
      return entry;
    endfunction


    // Drive random traffic, one step per clock
    initial begin
      for (int index = 0; index < HISTORY; index++) begin
        past[index] = no_reads();
      end
      step = 0;
      ctl_if.node_en <= 1'b0;
      ctl_if.run_en <= 1'b0;
      ctl_if.node_we <= 1'b0;
      ctl_if.run_we <= 1'b0;
      ctl_if.node_addr <= '0;
      ctl_if.node_wdata <= '0;
      ctl_if.root_wdata <= '0;
      ctl_if.run_row <= '0;
      ctl_if.run_wmask <= '0;
      ctl_if.run_wdata <= '0;
      forever begin
        reads_t issue;
        bit     active;
        @(posedge clk);
        step++;
        // Compare the answers that are due at this edge
        for (int lane = 0; lane < LANES; lane++) begin
          node_t     node_rdata;
          root_ext_t root_rdata;
          run_t      run_rdata;
          node_rdata = (lane == 0) ? rd_if[0].node_rdata : rd_if[1].node_rdata;
          root_rdata = (lane == 0) ? rd_if[0].root_rdata : rd_if[1].root_rdata;
          run_rdata  = (lane == 0) ? rd_if[0].run_rdata : rd_if[1].run_rdata;
          if (past[NODE_LAT].lane_node[lane].valid && past[NODE_LAT].lane_node[lane].known) begin
            check(
                node_rdata == past[NODE_LAT].lane_node[lane].entry.node &&
                    root_rdata == past[NODE_LAT].lane_node[lane].entry.ext,
                $sformatf("level %0d lane %0d node read", LEVEL, lane));
          end
          if (!IS_ROOT) begin
            check(root_rdata == '0, $sformatf("level %0d lane %0d root data", LEVEL, lane));
          end
          if (past[RUN_LAT].lane_run[lane].valid && past[RUN_LAT].lane_run[lane].known) begin
            check(run_rdata == past[RUN_LAT].lane_run[lane].word, $sformatf(
                  "level %0d lane %0d run read", LEVEL, lane));
          end
        end
        if (past[NODE_CTL_LAT].ctl_node.valid && past[NODE_CTL_LAT].ctl_node.known) begin
          check(
              ctl_if.node_rdata == past[NODE_CTL_LAT].ctl_node.entry.node &&
                  ctl_if.root_rdata == past[NODE_CTL_LAT].ctl_node.entry.ext,
              $sformatf("level %0d control node read", LEVEL));
        end
        for (int bank = 0; bank < RUN_BANKS; bank++) begin
          if (past[RUN_CTL_LAT].ctl_run[bank].valid && past[RUN_CTL_LAT].ctl_run[bank].known) begin
            check(ctl_if.run_rdata[bank] == past[RUN_CTL_LAT].ctl_run[bank].word, $sformatf(
                  "level %0d control run read, bank %0d", LEVEL, bank));
          end
        end

        for (int index = HISTORY - 1; index > 0; index--) begin
          past[index] = past[index-1];
        end
        past[0] = no_reads();
        issue = no_reads();
        active = traffic && init_done[pool] && !rst;

        // Keep the writes that are still in the input stages
        // A write issued at step w passes WR_LAT - 1 stage registers and is
        // lost to reset seen up to step w + WR_LAT - 1.
        while (recent_node.size() != 0 && step - recent_node[0].step >= int'(NODE_WR_LAT[LEVEL])) begin
          void'(recent_node.pop_front());
        end
        while (recent_run.size() != 0 && step - recent_run[0].step >= int'(RUN_WR_LAT[LEVEL])) begin
          void'(recent_run.pop_front());
        end

        // Drop what reset stops in the RAM stages
        // Reset clears the stage enables, so a read whose first L - 1
        // cycles saw reset returns nothing, and a write in the input stage
        // is lost. The model forgets such a write's words.
        if (rst) begin
          for (int index = 1; index < HISTORY; index++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (index < NODE_LAT) begin
                past[index].lane_node[lane].valid = 1'b0;
              end
              if (index < RUN_LAT) begin
                past[index].lane_run[lane].valid = 1'b0;
              end
            end
            if (index < NODE_CTL_LAT) begin
              past[index].ctl_node.valid = 1'b0;
            end
            for (int bank = 0; bank < RUN_BANKS; bank++) begin
              if (index < RUN_CTL_LAT) begin
                past[index].ctl_run[bank].valid = 1'b0;
              end
            end
          end
          for (int slot = 0; slot < recent_node.size(); slot++) begin
            forget_node(recent_node[slot].index);
          end
          for (int slot = 0; slot < recent_run.size(); slot++) begin
            for (int bank = 0; bank < RUN_BANKS; bank++) begin
              if (recent_run[slot].mask[bank]) begin
                forget_run(recent_run[slot].row * RUN_BANKS + bank);
              end
            end
          end
        end

        // Drop the root reads in flight at reset, because the sweep clears the table again
        if (rst && IS_ROOT) begin
          node_model.delete();
          lane_node_model.delete();
          node_landing.delete();
          for (int index = 0; index < HISTORY; index++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              past[index].lane_node[lane].valid = 1'b0;
            end
            past[index].ctl_node.valid = 1'b0;
          end
        end

        // Mark every root entry empty once the sweep is done
        if (IS_ROOT && active && node_model.num() == 0) begin
          for (int unsigned index = 0; index < ROOTS; index++) begin
            node_model[index] = '0;
            lane_node_model[index] = '0;
          end
        end

        land_lane_writes();

        // Lane reads, also during reset and the sweep
        for (int lane = 0; lane < LANES; lane++) begin
          int unsigned node_index;
          int unsigned run_addr;
          logic node_en;
          logic run_en;
          node_index = pick_index(NODES);
          run_addr = pick_index(RUNS);
          node_en = traffic && ($urandom_range(99) < 70);
          run_en = traffic && ($urandom_range(99) < 70);
          // Only the root table is unknown during reset and the sweep
          issue.lane_node[lane] = expect_lane_node(node_index, node_en && (active || !IS_ROOT));
          issue.lane_run[lane] = expect_lane_run(run_addr, run_en);
          if (lane == 0) begin
            rd_if[0].node_en   <= {NODE_READ_COPIES{node_en}};
            rd_if[0].node_addr <= {NODE_READ_COPIES{NODE_AW'(node_index)}};
            rd_if[0].run_en    <= {RUN_READ_COPIES{run_en}};
            rd_if[0].run_addr  <= {RUN_READ_COPIES{RUN_AW'(run_addr)}};
          end else begin
            rd_if[1].node_en   <= {NODE_READ_COPIES{node_en}};
            rd_if[1].node_addr <= {NODE_READ_COPIES{NODE_AW'(node_index)}};
            rd_if[1].run_en    <= {RUN_READ_COPIES{run_en}};
            rd_if[1].run_addr  <= {RUN_READ_COPIES{RUN_AW'(run_addr)}};
          end
        end

        // One control operation per port once initialized
        ctl_if.node_en <= 1'b0;
        ctl_if.run_en  <= 1'b0;
        if (active) begin
          int unsigned node_index;
          int unsigned row;
          int unsigned choice;
          entry_t entry;
          logic [RUN_BANKS-1:0] mask;
          run_t [RUN_BANKS-1:0] words;

          node_index = pick_index(NODES);
          choice = $urandom_range(99);
          if (choice < 40) begin
            issue.ctl_node = expect_node(node_index, 1'b1);
            ctl_if.node_en   <= 1'b1;
            ctl_if.node_we   <= 1'b0;
            ctl_if.node_addr <= NODE_AW'(node_index);
          end else if (choice < 70) begin
            entry = random_entry();
            ctl_if.node_en <= 1'b1;
            ctl_if.node_we <= 1'b1;
            ctl_if.node_addr <= NODE_AW'(node_index);
            ctl_if.node_wdata <= entry.node;
            ctl_if.root_wdata <= IS_ROOT ? entry.ext : root_ext_t'($urandom);
            node_model[node_index] = entry;
            node_landing.push_back('{due: step + 1 + int'(NODE_LAG), forget: 1'b0, index: node_index,
                                     entry: entry});
            if (NODE_WR_LAT[LEVEL] > 1) begin
              recent_node.push_back('{step: step, index: node_index});
            end
          end

          row = pick_index(ROWS);
          choice = $urandom_range(99);
          if (choice < 40) begin
            for (int bank = 0; bank < RUN_BANKS; bank++) begin
              issue.ctl_run[bank] = expect_run(row * RUN_BANKS + bank, 1'b1);
            end
            ctl_if.run_en <= 1'b1;
            ctl_if.run_we <= 1'b0;
            ctl_if.run_row <= RUN_ROW_AW'(row);
            ctl_if.run_wmask <= RUN_BANKS'($urandom);
          end else if (choice < 70) begin
            mask = RUN_BANKS'($urandom);
            for (int bank = 0; bank < RUN_BANKS; bank++) begin
              words[bank] = run_t'($urandom);
              if (mask[bank]) begin
                run_model[row*RUN_BANKS+bank] = words[bank];
                run_landing.push_back('{due: step + 1 + int'(RUN_LAG), forget: 1'b0,
                                        addr: row * RUN_BANKS + bank, word: words[bank]});
              end
            end
            ctl_if.run_en <= 1'b1;
            ctl_if.run_we <= 1'b1;
            ctl_if.run_row <= RUN_ROW_AW'(row);
            ctl_if.run_wmask <= mask;
            if (RUN_WR_LAT[LEVEL] > 1) begin
              recent_run.push_back('{step: step, row: row, mask: mask});
            end
            ctl_if.run_wdata <= words;
          end
        end
        past[0] = issue;
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Count cycles from the end of reset to each init_done
  task automatic check_init();
    int unsigned waited;
    waited = 0;
    while (!init_done[0] && waited < INIT_LIMIT) begin
      if (waited == 1) begin
        check(init_done[1], "node level ready right after reset");
      end
      @(posedge clk);
      waited++;
    end
    check(waited == ROOTS, $sformatf("root sweep took %0d cycles", waited));
  endtask

  initial begin
    void'($urandom(SEED));

    $display("phase 1: reset and root sweep");
    traffic = 1'b1;
    wait_cycles(4);
    check(init_done == '0, "init_done low in reset");
    rst <= 1'b0;
    @(posedge clk);
    check_init();

    $display("phase 2: random reads and writes");
    wait_cycles(20000);

    $display("phase 3: reset in mid-traffic");
    for (int round = 0; round < 3; round++) begin
      @(posedge clk);
      rst <= 1'b1;
      wait_cycles(1 + round);
      rst <= 1'b0;
      @(posedge clk);
      check(init_done == '0, "init_done low after reset");
      check_init();
      wait_cycles(3000);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    running = 1'b0;
  end

endmodule
