// Allocator unit testbench

module gr_alloc_tb;
  import gr_pkg::*;

  // Helpers take int arguments and discard some results on purpose
  /* verilator lint_off UNUSEDSIGNAL */

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned WAIT_LIMIT = 200_000;
  // Cycles from a publish request to its grant when nothing holds it back
  localparam longint PROMPT_GRANT = 8;
  localparam int unsigned RETIRE_BOUND = 1024;
  localparam int unsigned PENDING_BOUND = 1024;
  localparam int unsigned LARGEST = 1 << MAX_ORDER;

  // Delete reserve: one node, and one run block of every order, which holds
  // the head and tail blocks of any dense node
  localparam int unsigned NODE_RESERVE = 1;
  localparam int unsigned RUN_RESERVE = 2 * LARGEST - 1;
  localparam int unsigned BATCH = 1000;

  // Worst-case answer times, counted from the cycle the request is driven
  localparam int unsigned NODE_ACK_BOUND = 5;
  // A run request can wait behind one free of six cycles and one reserve
  // refill of ten cycles
  localparam int unsigned RUN_ACK_BOUND = 32;
  // An abort returns one run block every six cycles
  localparam int unsigned ABORT_BOUND = 6 * PENDING_BOUND + 40;

  // Ownership states of the reference model
  localparam byte OWN_FREE = 0;
  localparam byte OWN_PENDING = 1;
  localparam byte OWN_LIVE = 2;
  localparam byte OWN_LIMBO = 3;

  typedef struct {
    bit run;
    int level;
    int order;
    int addr;
  } block_t;

  typedef struct {
    longint admit_cycle;
    longint due;
    int     tag;
  } flight_t;

  logic clk;
  logic rst;
  longint cycle;
  int errors;
  int passed;
  int failed;
  int node_wait_max;
  int run_wait_max;
  int abort_wait_max;

  gr_alloc_if alloc_if ();
  gr_epoch_if epoch_if ();
  gr_csr_if csr_if ();

  gr_alloc u_dut (
      .clk  (clk),
      .rst  (rst),
      .alloc(alloc_if.alloc),
      .epoch(epoch_if.alloc),
      .csr  (csr_if.alloc)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial cycle = 0;

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Reference model of ownership
  byte     node_state    [LEVELS] [];
  int      node_tag      [LEVELS] [];
  byte     word_state    [LEVELS] [];
  int      word_tag      [LEVELS] [];
  int      node_busy     [LEVELS];
  int      word_busy     [LEVELS];
  longint  grant_cycle   [     $];
  int      grant_epoch   [     $];
  block_t  pending_list  [     $];
  block_t  retire_list   [     $];
  block_t  live_list     [     $];
  int      publishes;

  // Blocks that entered limbo and are not yet seen to leave it
  typedef struct {
    block_t block;
    int     publish;
  } limbo_entry_t;

  limbo_entry_t limbo_entries[$];
  longint       limbo_checks;
  longint       limbo_busy_checks;
  longint       limbo_exact_checks;
  int           limbo_used_max;

  // Behavioural lookup pipeline
  flight_t lane_queue    [ LANES] [$ ];
  int      admit_percent;
  int      lane_delay    [ LANES];
  bit      pipe_enable;

  task automatic model_reset();
    for (int level = 0; level < LEVELS; level++) begin
      node_state[level] = new[NODE_DEPTH[level]];
      node_tag[level]   = new[NODE_DEPTH[level]];
      word_state[level] = new[RUN_DEPTH[level]];
      word_tag[level]   = new[RUN_DEPTH[level]];
      node_busy[level]  = 0;
      word_busy[level]  = 0;
    end
    grant_cycle.delete();
    grant_epoch.delete();
    pending_list.delete();
    retire_list.delete();
    live_list.delete();
    limbo_entries.delete();
    publishes = 0;
  endtask

  function automatic longint oldest_admit();
    longint oldest;
    oldest = 64'h7fff_ffff_ffff_ffff;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_queue[lane].size() != 0 && lane_queue[lane][0].admit_cycle < oldest) begin
        oldest = lane_queue[lane][0].admit_cycle;
      end
    end
    return oldest;
  endfunction

  function automatic bit limbo_safe(input int publish);
    return oldest_admit() > grant_cycle[publish];
  endfunction

  function automatic int model_inflight(input int tag);
    int count;
    count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      foreach (lane_queue[lane][entry]) begin
        if (lane_queue[lane][entry].tag == tag) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Drop the limbo entry of a reused unit
  function automatic void limbo_entry_left(input bit run, input int level, input int addr);
    foreach (limbo_entries[entry]) begin
      block_t block;
      int size;
      block = limbo_entries[entry].block;
      size  = block.run ? (1 << block.order) : 1;
      if (block.run == run && block.level == level && addr >= block.addr &&
          addr < block.addr + size) begin
        limbo_entries.delete(entry);
        return;
      end
    end
  endfunction

  // Count the limbo entries that rule 3 still holds
  function automatic int limbo_held();
    int count;
    count = 0;
    foreach (limbo_entries[entry]) begin
      if (!limbo_safe(limbo_entries[entry].publish)) count++;
    end
    return count;
  endfunction

  // Take one unit of a block out of the free state
  function automatic void claim(input bit run, input int level, input int addr);
    byte   state;
    int    tag;
    string kind;
    kind  = run ? "run word" : "node";
    state = run ? word_state[level][addr] : node_state[level][addr];
    tag   = run ? word_tag[level][addr] : node_tag[level][addr];
    if (state == OWN_LIMBO) begin
      limbo_entry_left(run, level, addr);
      if (!limbo_safe(tag)) begin
        fail(
            $sformatf(
            "%s %0d of level %0d reused while a lookup of its epoch is in flight", kind, addr, level
            ));
      end
    end else if (state != OWN_FREE) begin
      fail($sformatf("%s %0d of level %0d handed out while state %0d", kind, addr, level, state));
    end
    if (state == OWN_FREE) begin
      if (run) word_busy[level]++;
      else node_busy[level]++;
    end
    if (run) word_state[level][addr] = OWN_PENDING;
    else node_state[level][addr] = OWN_PENDING;
  endfunction

  function automatic void set_block(input block_t block, input byte state, input int tag);
    int size;
    size = block.run ? (1 << block.order) : 1;
    for (int unit = 0; unit < size; unit++) begin
      if (block.run) begin
        if (state == OWN_FREE && word_state[block.level][block.addr+unit] != OWN_FREE) begin
          word_busy[block.level]--;
        end
        word_state[block.level][block.addr+unit] = state;
        word_tag[block.level][block.addr+unit]   = tag;
      end else begin
        if (state == OWN_FREE && node_state[block.level][block.addr] != OWN_FREE) begin
          node_busy[block.level]--;
        end
        node_state[block.level][block.addr] = state;
        node_tag[block.level][block.addr]   = tag;
      end
    end
  endfunction

  function automatic int free_nodes(input int level);
    return NODE_DEPTH[level] - node_busy[level];
  endfunction

  function automatic int free_words(input int level);
    return RUN_DEPTH[level] - word_busy[level];
  endfunction

  // True when the model holds a free aligned block of the order
  function automatic bit free_block_exists(input int level, input int order);
    int size;
    size = 1 << order;
    for (int base = 0; base < RUN_DEPTH[level]; base += size) begin
      bit all_free;
      all_free = 1'b1;
      for (int unit = 0; unit < size; unit++) begin
        if (word_state[level][base+unit] != OWN_FREE) begin
          all_free = 1'b0;
          break;
        end
      end
      if (all_free) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drive the lookup pipeline and check the epoch counters
  always @(negedge clk) begin
    if (rst) begin
      epoch_if.admit <= '0;
      epoch_if.release_valid <= '0;
      epoch_if.release_epoch <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_queue[lane].delete();
      end
    end else begin
      logic [LANES-1:0] admit;
      logic [LANES-1:0] release_valid;
      logic [LANES-1:0][EPOCH_W-1:0] release_epoch;

      // Compare the counters and the epoch
      for (int tag = 0; tag < EPOCHS; tag++) begin
        if (int'(csr_if.epoch_inflight[tag]) != model_inflight(tag)) begin
          fail($sformatf(
               "epoch %0d in flight %0d, expected %0d",
               tag,
               csr_if.epoch_inflight[tag],
               model_inflight(
                   tag
               )
               ));
        end
      end
      if (!alloc_if.publish_grant && int'(epoch_if.epoch) != publishes % EPOCHS) begin
        fail($sformatf("epoch %0d, expected %0d", epoch_if.epoch, publishes % EPOCHS));
      end

      // Release the lookups that are due, in order per lane
      release_valid = '0;
      release_epoch = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_queue[lane].size() != 0 && lane_queue[lane][0].due <= cycle) begin
          release_valid[lane] = 1'b1;
          release_epoch[lane] = EPOCH_W'(lane_queue[lane][0].tag);
          void'(lane_queue[lane].pop_front());
        end
      end

      // Admit new lookups with random gaps
      admit = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pipe_enable && ($urandom_range(99) < admit_percent)) begin
          admit[lane] = 1'b1;
          lane_queue[lane].push_back('{cycle,
                                     cycle + longint'(DRAIN_CYCLES) + longint'(lane_delay[lane]),
                                     int'(epoch_if.epoch)});
        end
      end
      epoch_if.admit <= admit;
      epoch_if.release_valid <= release_valid;
      epoch_if.release_epoch <= release_epoch;
    end
  end

  // Check limbo_used in every cycle
  // The count is read 2 ns after the falling edge, after the builder model
  // has moved the blocks of a grant into the model's limbo. Every block
  // whose epoch a lookup may still read must be counted, and no block that
  // never entered limbo or was seen to leave it. Blocks enter only at a
  // grant, so the count rises only by the blocks of the grant before. An
  // empty limbo shows that every entry has left.
  initial begin
    bit grant_q;
    int grant_blocks_q;
    int used_q;
    grant_q = 1'b0;
    grant_blocks_q = 0;
    used_q = 0;
    forever begin
      @(negedge clk);
      #2;
      if (rst) begin
        grant_q = 1'b0;
        grant_blocks_q = 0;
        used_q = 0;
      end else begin
        int used;
        int held;
        int listed;
        int rise_limit;
        used   = int'(csr_if.limbo_used);
        held   = limbo_held();
        listed = limbo_entries.size();
        limbo_checks++;
        if (listed != 0) limbo_busy_checks++;
        if (listed != 0 && held == listed) limbo_exact_checks++;
        if (used > limbo_used_max) limbo_used_max = used;

        // Compare with the model's entries
        if (used < held || used > listed) begin
          fail($sformatf("limbo_used %0d, expected %0d to %0d (%0d held by lookups, %0d not seen to leave)",
                         used, held, listed, held, listed));
        end
        if (alloc_if.limbo_empty && used != 0) begin
          fail($sformatf("limbo_used %0d with limbo_empty", used));
        end

        // Bound the rise by the grant of the cycle before
        rise_limit = used_q + (grant_q ? grant_blocks_q : 0);
        if (used > rise_limit) begin
          fail($sformatf("limbo_used rose from %0d to %0d with %0d blocks granted", used_q, used,
                         grant_q ? grant_blocks_q : 0));
        end
        grant_q = alloc_if.publish_req && alloc_if.publish_grant;
        grant_blocks_q = retire_list.size();
        used_q = used;

        // Forget the entries once limbo is seen empty
        if (alloc_if.limbo_empty && used == 0) limbo_entries.delete();
      end
    end
  end

  // Builder bus-functional model
  task automatic builder_idle();
    alloc_if.start = 1'b0;
    alloc_if.add_cmd = 1'b1;
    alloc_if.node_req = 1'b0;
    alloc_if.node_level = '0;
    alloc_if.run_req = 1'b0;
    alloc_if.run_level = '0;
    alloc_if.run_order = '0;
    alloc_if.retire_valid = 1'b0;
    alloc_if.retire_blk = '0;
    alloc_if.publish_req = 1'b0;
    alloc_if.abort = 1'b0;
  endtask

  // Hold a request through the end of its acknowledge cycle
  task automatic release_after_ack();
    @(posedge clk);
    #1;
  endtask

  task automatic cmd_start(input bit add);
    @(negedge clk);
    alloc_if.start   = 1'b1;
    alloc_if.add_cmd = add;
    @(negedge clk);
    alloc_if.start = 1'b0;
  endtask

  task automatic alloc_node(input int level, output bit ok, output int index);
    int waited;
    alloc_if.node_req = 1'b1;
    alloc_if.node_level = LEVEL_W'(level);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("node request never acknowledged");
        break;
      end
    end while (!alloc_if.node_ack);
    ok = alloc_if.node_ok;
    index = int'(alloc_if.node_index);
    if (waited > node_wait_max) node_wait_max = waited;
    if (waited > NODE_ACK_BOUND) fail($sformatf("node request answered after %0d cycles", waited));
    release_after_ack();
    alloc_if.node_req = 1'b0;
    if (ok) begin
      if (level == 0 || index >= NODE_DEPTH[level]) begin
        fail($sformatf("node %0d out of range at level %0d", index, level));
      end else begin
        claim(1'b0, level, index);
        pending_list.push_back('{1'b0, level, 0, index});
      end
    end
  endtask

  task automatic alloc_run(input int level, input int order, output bit ok, output int base);
    int waited;
    alloc_if.run_req = 1'b1;
    alloc_if.run_level = LEVEL_W'(level);
    alloc_if.run_order = ORDER_W'(order);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("run request never acknowledged");
        break;
      end
    end while (!alloc_if.run_ack);
    ok   = alloc_if.run_ok;
    base = int'(alloc_if.run_base);
    if (waited > run_wait_max) run_wait_max = waited;
    if (waited > RUN_ACK_BOUND) fail($sformatf("run request answered after %0d cycles", waited));
    release_after_ack();
    alloc_if.run_req = 1'b0;
    if (ok) begin
      if ((base % (1 << order)) != 0 || base + (1 << order) > RUN_DEPTH[level]) begin
        fail($sformatf("run block %0d of order %0d misplaced at level %0d", base, order, level));
      end else begin
        for (int unit = 0; unit < (1 << order); unit++) begin
          claim(1'b1, level, base + unit);
        end
        pending_list.push_back('{1'b1, level, order, base});
      end
    end
  endtask

  task automatic retire(input block_t block);
    int waited;
    @(negedge clk);
    alloc_if.retire_valid = 1'b1;
    alloc_if.retire_blk = '{
        kind: block.run ? BLK_RUN : BLK_NODE,
        level: LEVEL_W'(block.level),
        order: ORDER_W'(block.order),
        addr: RUN_AW'(block.addr)
    };
    waited = 0;
    #1;
    while (!alloc_if.retire_ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("retire never accepted");
        break;
      end
    end
    @(negedge clk);
    alloc_if.retire_valid = 1'b0;
    retire_list.push_back(block);
  endtask

  task automatic publish();
    int waited;
    int next;
    longint granted_at;
    alloc_if.publish_req = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("publish never granted");
        break;
      end
    end while (!alloc_if.publish_grant);
    granted_at = cycle;
    next = (publishes + 1) % EPOCHS;
    if (model_inflight(next) != 0) begin
      fail($sformatf(
           "publish granted with %0d lookups of epoch %0d in flight", model_inflight(next), next));
    end
    release_after_ack();
    alloc_if.publish_req = 1'b0;
    grant_cycle.push_back(granted_at);
    grant_epoch.push_back(publishes % EPOCHS);
    foreach (pending_list[entry]) begin
      set_block(pending_list[entry], OWN_LIVE, 0);
      live_list.push_back(pending_list[entry]);
    end
    foreach (retire_list[entry]) begin
      set_block(retire_list[entry], OWN_LIMBO, publishes);
      limbo_entries.push_back('{retire_list[entry], publishes});
    end
    pending_list.delete();
    retire_list.delete();
    publishes++;
  endtask

  task automatic abort_command();
    int waited;
    alloc_if.abort = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("abort never completed");
        break;
      end
    end while (!alloc_if.abort_done);
    if (waited > abort_wait_max) abort_wait_max = waited;
    release_after_ack();
    alloc_if.abort = 1'b0;
    foreach (pending_list[entry]) begin
      set_block(pending_list[entry], OWN_FREE, 0);
    end
    foreach (retire_list[entry]) begin
      live_list.push_back(retire_list[entry]);
    end
    pending_list.delete();
    retire_list.delete();
  endtask

  task automatic wait_limbo_empty();
    int waited;
    waited = 0;
    while (!alloc_if.limbo_empty) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("limbo never drained");
        break;
      end
    end
  endtask

  // Pick a random live block and hand it to the retire list
  task automatic retire_random();
    int pick;
    block_t block;
    pick  = $urandom_range(live_list.size() - 1);
    block = live_list[pick];
    live_list.delete(pick);
    retire(block);
  endtask

  // Let limbo drain, then compare occupancy with the model
  task automatic quiesce_check(input string where);
    wait_limbo_empty();
    repeat (2) @(negedge clk);
    for (int level = 0; level < LEVELS; level++) begin
      for (int index = 0; index < NODE_DEPTH[level]; index++) begin
        if (node_state[level][index] == OWN_LIMBO) begin
          if (!limbo_safe(node_tag[level][index])) begin
            fail($sformatf("node %0d of level %0d left limbo early", index, level));
          end
          node_state[level][index] = OWN_FREE;
          node_busy[level]--;
        end
      end
      for (int word = 0; word < RUN_DEPTH[level]; word++) begin
        if (word_state[level][word] == OWN_LIMBO) begin
          if (!limbo_safe(word_tag[level][word])) begin
            fail($sformatf("run word %0d of level %0d left limbo early", word, level));
          end
          word_state[level][word] = OWN_FREE;
          word_busy[level]--;
        end
      end
      if (int'(csr_if.node_used[level]) != node_busy[level]) begin
        fail($sformatf(
             "%s: level %0d node_used %0d, expected %0d",
             where,
             level,
             csr_if.node_used[level],
             node_busy[level]
             ));
      end
      if (int'(csr_if.reserve_level[level][31:16]) > free_words(level) ||
          int'(csr_if.reserve_level[level][31:16]) > RUN_RESERVE ||
          csr_if.reserve_level[level][15:0] != 16'(reserve_expected(level, 0))) begin
        fail($sformatf(
             "%s: level %0d reserve %08h with %0d nodes and %0d words free",
             where,
             level,
             csr_if.reserve_level[level],
             free_nodes(
                 level
             ),
             free_words(
                 level
             )
             ));
      end
      if (int'(csr_if.run_used[level]) != word_busy[level]) begin
        fail($sformatf(
             "%s: level %0d run_used %0d, expected %0d",
             where,
             level,
             csr_if.run_used[level],
             word_busy[level]
             ));
      end
    end
    if (csr_if.limbo_used != 0) begin
      fail($sformatf("%s: limbo_used %0d with limbo empty", where, csr_if.limbo_used));
    end
    limbo_entries.delete();
  endtask

  task automatic do_reset();
    builder_idle();
    pipe_enable = 1'b0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    model_reset();
    rst = 1'b0;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!csr_if.alloc_init_done) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail("initialization never finished");
        break;
      end
    end
  endtask

  // Free every live block of the model through retire and publish
  task automatic release_all();
    while (live_list.size() != 0) begin
      cmd_start(1'b0);
      for (int count = 0; count < BATCH && live_list.size() != 0; count++) begin
        retire_random();
      end
      publish();
    end
    quiesce_check("release all");
  endtask

  task automatic begin_test(input string name, output int errors_before);
    $display("[%0d] test %s", cycle, name);
    errors_before = errors;
  endtask

  task automatic end_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] test %s passed", cycle, name);
    end else begin
      failed++;
      $display("[%0d] test %s FAILED", cycle, name);
    end
  endtask

  // Random level with a bias to the small pools
  function automatic int random_level(input bit node);
    int level;
    if ($urandom_range(3) == 0) begin
      level = $urandom_range(LEVELS - 1);
    end else begin
      level = 8 + $urandom_range(LEVELS - 9);
    end
    if (node && level == 0) begin
      level = 1;
    end
    return level;
  endfunction

  function automatic int random_order();
    int roll;
    roll = $urandom_range(99);
    if (roll < 50) return $urandom_range(2);
    if (roll < 85) return 3 + $urandom_range(3);
    return 6 + $urandom_range(MAX_ORDER - 6);
  endfunction

  // One random route command
  task automatic random_command();
    bit add;
    bit ok;
    bit failed_alloc;
    int result;
    int allocations;
    int retires;
    add = ($urandom_range(99) < 70);
    cmd_start(add);
    failed_alloc = 1'b0;
    allocations  = 1 + $urandom_range(7);
    for (int count = 0; count < allocations && !failed_alloc; count++) begin
      bit node;
      int level;
      int order;
      node  = ($urandom_range(1) == 0);
      level = random_level(node);
      order = random_order();
      for (int attempt = 0; attempt < 2; attempt++) begin
        if (node) alloc_node(level, ok, result);
        else alloc_run(level, order, ok, result);
        if (ok || attempt == 1) break;
        if (alloc_if.limbo_empty) break;
        wait_limbo_empty();
      end
      failed_alloc = !ok;
    end
    if (failed_alloc) begin
      abort_command();
      return;
    end
    retires = (live_list.size() < 6) ? live_list.size() : $urandom_range(6);
    for (int count = 0; count < retires; count++) begin
      retire_random();
    end
    if ($urandom_range(99) < 85) begin
      publish();
    end else begin
      abort_command();
    end
  endtask

  // Tests
  task automatic test_init_basic();
    int errors_start;
    bit ok;
    int result;
    bit saw_ack;
    begin_test("init_basic", errors_start);
    do_reset();

    // Hold a request through the initialization sweep
    alloc_if.run_req = 1'b1;
    alloc_if.run_level = LEVEL_W'(2);
    alloc_if.run_order = ORDER_W'(4);
    saw_ack = 1'b0;
    while (!csr_if.alloc_init_done) begin
      @(negedge clk);
      if (alloc_if.run_ack) saw_ack = 1'b1;
    end
    if (saw_ack) fail("request answered before initialization finished");
    alloc_run(2, 4, ok, result);
    if (!ok) fail("first run request after initialization failed");
    for (int level = 0; level < LEVELS; level++) begin
      if (csr_if.node_used[level] != 0) fail("node_used not zero after reset");
    end
    alloc_node(1, ok, result);
    if (!ok) fail("node request at level 1 failed");
    alloc_node(0, ok, result);
    if (ok) fail("node request at level 0 succeeded");
    alloc_run(15, 8, ok, result);
    if (!ok) fail("run order 8 at level 15 failed");
    alloc_run(15, 9, ok, result);
    if (ok) fail("run order 9 succeeded");
    publish();
    quiesce_check("init_basic");
    end_test("init_basic", errors_start);
  endtask

  task automatic test_random(input int seed, input int commands);
    int errors_start;
    string name;
    name = $sformatf("random_seed%0d", seed);
    begin_test(name, errors_start);
    do_reset();
    void'($urandom(seed));
    wait_init();
    pipe_enable = 1'b1;
    for (int command = 0; command < commands; command++) begin
      lane_delay[0] = 0;
      admit_percent = $urandom_range(70);
      lane_delay[1] = ($urandom_range(3) == 0) ? $urandom_range(100) : 0;
      random_command();
      if (command % 100 == 99) begin
        $display("[%0d]   %0d commands, %0d live blocks", cycle, command + 1, live_list.size());
        quiesce_check(name);
      end
    end
    release_all();
    end_test(name, errors_start);
  endtask

  // Fill the node pool of one level, with and without the delete reserve
  task automatic test_node_exhaust();
    int errors_start;
    int level;
    int granted;
    bit ok;
    int result;
    level = 12;
    begin_test("node_exhaust", errors_start);
    do_reset();
    wait_init();
    pipe_enable = 1'b1;
    admit_percent = 50;
    granted = 0;
    ok = 1'b1;
    while (ok) begin
      cmd_start(1'b1);
      for (int count = 0; count < BATCH; count++) begin
        alloc_node(level, ok, result);
        if (!ok) break;
        granted++;
      end
      publish();
    end
    if (granted != NODE_DEPTH[level] - NODE_RESERVE) begin
      fail($sformatf("adds took %0d nodes, expected %0d", granted, NODE_DEPTH[level] - NODE_RESERVE
           ));
    end
    if (free_nodes(level) > NODE_RESERVE) fail("add failed with nodes to spare");
    check_reserve("node pool full", level, RUN_RESERVE);
    cmd_start(1'b0);
    for (int count = 0; count < NODE_RESERVE; count++) begin
      alloc_node(level, ok, result);
      if (!ok) fail("delete could not take the reserve");
    end
    alloc_node(level, ok, result);
    if (ok) fail("delete allocated from an empty pool");
    publish();
    if (int'(csr_if.node_used[level]) != NODE_DEPTH[level]) fail("node_used not full");
    check_reserve("node reserve taken", level, RUN_RESERVE);
    release_all();
    end_test("node_exhaust", errors_start);
  endtask

  // Expected reserve register of a level
  function automatic logic [31:0] reserve_expected(input int level, input int words);
    int nodes;
    nodes = (level == 0) ? 0 : ((free_nodes(level) < NODE_RESERVE) ? free_nodes(level) :
        NODE_RESERVE);
    return {16'(words), 16'(nodes)};
  endfunction

  task automatic check_reserve(input string where, input int level, input int words);
    @(negedge clk);
    if (csr_if.reserve_level[level] != reserve_expected(level, words)) begin
      fail($sformatf(
           "%s: reserve of level %0d reads %08h, expected %08h",
           where,
           level,
           csr_if.reserve_level[level],
           reserve_expected(
               level, words
           )
           ));
    end
  endtask

  // Reference model of a full run reserve
  // A delete gets the low end of the smallest held block of its order or
  // above, and the upper buddies of a split block are held again.
  bit reserve_slot[MAX_ORDER+1];

  function automatic void reserve_model_fill();
    foreach (reserve_slot[order]) reserve_slot[order] = 1'b1;
  endfunction

  function automatic bit reserve_model_take(input int order);
    for (int source = order; source <= MAX_ORDER; source++) begin
      if (reserve_slot[source]) begin
        reserve_slot[source] = 1'b0;
        for (int split = order; split < source; split++) reserve_slot[split] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int reserve_model_words();
    int words;
    words = 0;
    foreach (reserve_slot[order]) if (reserve_slot[order]) words += 1 << order;
    return words;
  endfunction

  // Take run blocks of one order with adds until one is refused
  task automatic fill_runs(input int level, input int order, output int blocks);
    bit ok;
    int result;
    blocks = 0;
    ok = 1'b1;
    while (ok) begin
      cmd_start(1'b1);
      for (int count = 0; count < BATCH; count++) begin
        alloc_run(level, order, ok, result);
        if (!ok) break;
        blocks++;
      end
      publish();
    end
  endtask

  // Fill a run pool with mixed orders, take the reserve, free it and take it back whole
  task automatic test_run_exhaust();
    int errors_start;
    int level;
    bit ok;
    int result;
    int order;
    int blocks;
    int words;
    int delete_orders[] = '{3, 3, 7, 7, 4, 0, 0, 1, 8, 2, 2, 6, 5, 8};
    level = 13;
    begin_test("run_exhaust", errors_start);
    do_reset();
    wait_init();
    pipe_enable = 1'b1;
    admit_percent = 40;

    // Fill with adds of random order, then with single words
    ok = 1'b1;
    while (ok) begin
      cmd_start(1'b1);
      for (int count = 0; count < BATCH; count++) begin
        order = random_order();
        alloc_run(level, order, ok, result);
        if (!ok) break;
      end
      publish();
    end
    fill_runs(level, 0, blocks);
    if (free_words(level) != RUN_RESERVE) begin
      fail($sformatf("adds left %0d words free, expected the reserve of %0d", free_words(level),
                     RUN_RESERVE));
    end
    check_reserve("full pool", level, RUN_RESERVE);

    // Take head and tail pairs, some of equal order, then drain the reserve by words
    reserve_model_fill();
    cmd_start(1'b0);
    foreach (delete_orders[step]) begin
      bit expected;
      expected = reserve_model_take(delete_orders[step]);
      alloc_run(level, delete_orders[step], ok, result);
      if (ok != expected) begin
        fail($sformatf("delete %0d of order %0d on a full pool: ok %0d, expected %0d", step,
                       delete_orders[step], ok, expected));
      end
    end
    publish();
    check_reserve("pairs taken", level, reserve_model_words());
    $display("run_exhaust: %0d reserve words left after the pairs", reserve_model_words());
    words = 0;
    cmd_start(1'b0);
    do begin
      alloc_run(level, 0, ok, result);
      if (ok) words++;
    end while (ok && words <= RUN_RESERVE);
    publish();
    if (words != reserve_model_words()) begin
      fail($sformatf("deletes drained %0d words, expected %0d", words, reserve_model_words()));
    end
    if (int'(csr_if.run_used[level]) != RUN_DEPTH[level]) fail("run_used not full");
    check_reserve("reserve taken", level, 0);
    release_all();
    check_reserve("pool released", level, RUN_RESERVE);

    // Every block must have merged back into largest blocks
    fill_runs(level, MAX_ORDER, blocks);
    fill_runs(level, 0, words);
    if (blocks * LARGEST + words != RUN_DEPTH[level] - RUN_RESERVE) begin
      fail($sformatf(
           "adds took %0d largest blocks and %0d words after freeing, expected %0d words",
           blocks,
           words,
           RUN_DEPTH[level] - RUN_RESERVE
           ));
    end
    if (blocks < RUN_DEPTH[level] / LARGEST - (MAX_ORDER + 2)) begin
      fail($sformatf("only %0d largest blocks after freeing", blocks));
    end
    cmd_start(1'b1);
    alloc_run(level, 0, ok, result);
    if (ok) fail("add allocated from a full pool");
    abort_command();
    release_all();
    end_test("run_exhaust", errors_start);
  endtask

  // Reclaimed blocks refill the reserve before adds can have them
  task automatic test_reserve_refill();
    int errors_start;
    int level;
    bit ok;
    int result;
    int blocks;
    int chunk;
    block_t block;
    level = 12;
    begin_test("reserve_refill", errors_start);
    do_reset();
    wait_init();
    pipe_enable = 1'b1;
    admit_percent = 40;
    lane_delay[1] = 0;

    // Fill half the chunks with largest blocks and the rest with single words
    cmd_start(1'b1);
    for (int count = 0; count < RUN_DEPTH[level] / LARGEST / 2; count++) begin
      alloc_run(level, MAX_ORDER, ok, result);
      if (!ok) fail("add of a largest block refused on an empty pool");
    end
    publish();
    fill_runs(level, 0, blocks);
    if (free_words(level) != RUN_RESERVE) fail("fill left more than the reserve free");
    check_reserve("filled", level, RUN_RESERVE);

    // A delete takes the reserve block and a second one is refused
    cmd_start(1'b0);
    alloc_run(level, MAX_ORDER, ok, result);
    if (!ok) fail("delete refused with the reserve full");
    alloc_run(level, MAX_ORDER, ok, result);
    if (ok) fail("second delete took a block that is not in the reserve");
    publish();
    check_reserve("one block taken", level, RUN_RESERVE - LARGEST);

    // The first block that comes back goes to the reserve
    cmd_start(1'b0);
    for (int entry = 0; entry < live_list.size(); entry++) begin
      if (live_list[entry].run && live_list[entry].level == level &&
          live_list[entry].order == MAX_ORDER) begin
        block = live_list[entry];
        live_list.delete(entry);
        retire(block);
        break;
      end
    end
    publish();
    wait_limbo_empty();
    quiesce_check("refill");
    check_reserve("refilled", level, RUN_RESERVE);
    cmd_start(1'b1);
    alloc_run(level, MAX_ORDER, ok, result);
    if (ok) fail("add took a reclaimed block ahead of the reserve");
    abort_command();
    cmd_start(1'b0);
    alloc_run(level, MAX_ORDER, ok, result);
    if (!ok) fail("delete refused after the refill");
    publish();

    // Of two blocks that come back, the second is free for adds
    cmd_start(1'b0);
    for (int count = 0; count < 2; count++) begin
      for (int entry = 0; entry < live_list.size(); entry++) begin
        if (live_list[entry].run && live_list[entry].level == level &&
            live_list[entry].order == MAX_ORDER) begin
          block = live_list[entry];
          live_list.delete(entry);
          retire(block);
          break;
        end
      end
    end
    publish();
    quiesce_check("two returned");
    check_reserve("two returned", level, RUN_RESERVE);
    cmd_start(1'b1);
    alloc_run(level, MAX_ORDER, ok, result);
    if (!ok) fail("add refused with a block free beyond the reserve");
    alloc_run(level, MAX_ORDER, ok, result);
    if (ok) fail("add took a reserve block");
    publish();

    // A whole chunk that comes back merges and refills the largest order
    cmd_start(1'b0);
    alloc_run(level, MAX_ORDER, ok, result);
    if (!ok) fail("delete refused the largest reserve block");
    publish();
    check_reserve("largest taken", level, RUN_RESERVE - LARGEST);
    chunk = -1;
    for (int candidate = 0; candidate < RUN_DEPTH[level] / LARGEST && chunk < 0; candidate++) begin
      int words;
      int pieces;
      words  = 0;
      pieces = 0;
      foreach (live_list[entry]) begin
        if (live_list[entry].run && live_list[entry].level == level &&
            live_list[entry].addr / LARGEST == candidate) begin
          words += 1 << live_list[entry].order;
          pieces++;
        end
      end
      if (words == LARGEST && pieces > 1) chunk = candidate;
    end
    blocks = 0;
    cmd_start(1'b0);
    for (int entry = live_list.size() - 1; entry >= 0; entry--) begin
      if (live_list[entry].run && live_list[entry].level == level &&
          live_list[entry].addr / LARGEST == chunk) begin
        block = live_list[entry];
        live_list.delete(entry);
        retire(block);
        blocks++;
      end
    end
    publish();
    quiesce_check("chunk returned");
    if (chunk < 0) begin
      fail("no chunk is held whole by live blocks");
    end else begin
      check_reserve("chunk merged", level, RUN_RESERVE);
      cmd_start(1'b1);
      alloc_run(level, 0, ok, result);
      if (ok) fail("add took a word of the merged chunk ahead of the reserve");
      abort_command();
    end
    release_all();
    check_reserve("released", level, RUN_RESERVE);
    end_test("reserve_refill", errors_start);
  endtask

  // Large retire, then quick publishes while lane 1 releases late
  task automatic test_limbo_delay();
    int errors_start;
    int level;
    bit ok;
    int result;
    longint big_grant;
    longint requested;
    int big_tag;
    int next_epoch;
    bit prompt;
    level = 14;
    begin_test("limbo_delay", errors_start);
    do_reset();
    wait_init();
    pipe_enable   = 1'b1;
    admit_percent = 20;
    lane_delay[0] = 0;
    lane_delay[1] = 600;

    // Fill the level completely
    while (free_nodes(
        level
    ) != 0) begin
      cmd_start(1'b0);
      for (int count = 0; count < BATCH && free_nodes(level) != 0; count++) begin
        alloc_node(level, ok, result);
        if (!ok) fail("fill of the node pool failed");
      end
      publish();
    end
    repeat (800) @(negedge clk);

    // Retire many nodes in one publish
    cmd_start(1'b0);
    for (int count = 0; count < 900; count++) begin
      retire_random();
    end
    publish();
    big_grant = cycle;
    if (alloc_if.limbo_empty) fail("limbo empty right after a large publish");

    // A full pool fails while limbo still waits on the delayed lane
    cmd_start(1'b0);
    alloc_node(level, ok, result);
    if (ok) fail("allocation from a full pool succeeded");
    if (alloc_if.limbo_empty) fail("limbo drained while the delayed lane holds its epoch");
    abort_command();

    // Quick publishes that wrap the epoch onto the large batch's tag
    big_tag = grant_epoch[$];
    for (int command = 0; command < 9; command++) begin
      cmd_start(1'b0);
      alloc_node(LEVELS - 1, ok, result);
      if (!ok) fail("allocation at another level failed");
      retire_random();

      // Expect a prompt grant when the next epoch is free of lookups and limbo
      next_epoch = (publishes + 1) % EPOCHS;
      prompt = (model_inflight(next_epoch) == 0) && (next_epoch != big_tag);
      requested = cycle;
      publish();
      if (prompt && (grant_cycle[$] - requested > PROMPT_GRANT)) begin
        fail($sformatf(
             "publish into free epoch %0d granted after %0d cycles",
             next_epoch,
             grant_cycle[$] - requested
             ));
      end
    end

    // Retry once limbo has drained
    cmd_start(1'b0);
    wait_limbo_empty();
    alloc_node(level, ok, result);
    if (!ok) fail("retry after limbo drained failed");
    publish();
    if (oldest_admit() <= big_grant) begin
      fail("test ended before the delayed lane drained");
    end
    release_all();
    lane_delay[1] = 0;
    end_test("limbo_delay", errors_start);
  endtask

  // Publishes with nothing to retire must still wait for the next epoch
  task automatic test_epoch_wrap();
    int errors_start;
    bit ok;
    int result;
    longint started;
    begin_test("epoch_wrap", errors_start);
    do_reset();
    wait_init();
    pipe_enable   = 1'b1;
    admit_percent = 20;
    lane_delay[0] = 0;
    lane_delay[1] = 600;
    repeat (100) @(negedge clk);
    started = cycle;
    for (int command = 0; command < 2 * EPOCHS; command++) begin
      cmd_start(1'b1);
      alloc_node(LEVELS - 1, ok, result);
      if (!ok) fail("node allocation failed");
      publish();
    end
    if (cycle - started < 600) begin
      fail($sformatf(
           "%0d publishes took only %0d cycles past a delayed lane", 2 * EPOCHS, cycle - started));
    end
    lane_delay[1] = 0;
    release_all();
    end_test("epoch_wrap", errors_start);
  endtask

  // Retire and pending bounds, and abort of both lists
  task automatic test_bounds();
    int errors_start;
    bit ok;
    int result;
    begin_test("bounds", errors_start);
    do_reset();
    wait_init();
    pipe_enable   = 1'b1;
    admit_percent = 50;

    // Pending list bound
    cmd_start(1'b1);
    for (int count = 0; count < PENDING_BOUND; count++) begin
      alloc_node(9, ok, result);
      if (!ok) fail("allocation below the pending bound failed");
    end
    @(negedge clk);
    if (!alloc_if.retire_full) fail("retire_full low with a full pending list");
    alloc_node(9, ok, result);
    if (ok) fail("allocation beyond the pending bound succeeded");
    publish();
    if (alloc_if.retire_full) fail("retire_full high after publish");

    // Retire list bound, then drop it with an abort
    cmd_start(1'b0);
    for (int count = 0; count < RETIRE_BOUND; count++) begin
      retire_random();
    end
    @(negedge clk);
    if (!alloc_if.retire_full) fail("retire_full low with a full retire list");
    #1;
    alloc_if.retire_valid = 1'b1;
    alloc_if.retire_blk   = '{kind: BLK_NODE, level: LEVEL_W'(9), order: '0, addr: '0};
    #1;
    if (alloc_if.retire_ready) fail("retire accepted beyond the bound");
    @(negedge clk);
    alloc_if.retire_valid = 1'b0;
    alloc_node(9, ok, result);
    abort_command();
    quiesce_check("bounds");

    // Roll back a full pending list of run blocks on one level
    cmd_start(1'b1);
    for (int count = 0; count < PENDING_BOUND; count++) begin
      alloc_run(10, 0, ok, result);
      if (!ok) fail("run allocation below the pending bound failed");
    end
    abort_command();
    if (abort_wait_max > ABORT_BOUND) begin
      fail($sformatf("abort of %0d run blocks took %0d cycles", PENDING_BOUND, abort_wait_max));
    end
    quiesce_check("bounds abort");
    release_all();
    end_test("bounds", errors_start);
  endtask

  // Reset in the middle of traffic, then a request in the first cycle
  task automatic test_reset_midway(input int seed);
    int errors_start;
    bit ok;
    int result;
    begin_test("reset_midway", errors_start);
    do_reset();
    void'($urandom(seed));
    wait_init();
    pipe_enable   = 1'b1;
    admit_percent = 70;
    fork
      begin
        for (int command = 0; command < 1000; command++) begin
          random_command();
        end
      end
      begin
        repeat (3000 + $urandom_range(2000)) @(negedge clk);
      end
    join_any
    disable fork;
    do_reset();
    pipe_enable = 1'b1;
    while (!csr_if.alloc_init_done) @(negedge clk);
    alloc_if.start = 1'b1;
    alloc_if.add_cmd = 1'b1;
    alloc_if.run_req = 1'b1;
    alloc_if.run_level = LEVEL_W'(LEVELS - 1);
    alloc_if.run_order = ORDER_W'(3);
    @(negedge clk);
    alloc_if.start = 1'b0;
    alloc_run(LEVELS - 1, 3, ok, result);
    if (!ok) fail("run request after reset failed");
    alloc_node(LEVELS - 1, ok, result);
    if (!ok) fail("node request after reset failed");
    publish();
    quiesce_check("reset_midway");
    release_all();
    end_test("reset_midway", errors_start);
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    node_wait_max = 0;
    run_wait_max = 0;
    abort_wait_max = 0;
    limbo_checks = 0;
    limbo_busy_checks = 0;
    limbo_exact_checks = 0;
    limbo_used_max = 0;
    admit_percent = 50;
    lane_delay[0] = 0;
    lane_delay[1] = 0;
    pipe_enable = 1'b0;
    builder_idle();
    rst = 1'b1;
    test_init_basic();
    test_bounds();
    test_node_exhaust();
    test_run_exhaust();
    test_reserve_refill();
    test_limbo_delay();
    test_epoch_wrap();
    test_random(11, 400);
    test_random(23, 400);
    test_random(37, 400);
    test_reset_midway(5);
    $display("limbo_used checked in %0d cycles, %0d with blocks in limbo, %0d of them exact, up to %0d",
             limbo_checks, limbo_busy_checks, limbo_exact_checks, limbo_used_max);
    if (limbo_busy_checks == 0 || limbo_exact_checks == 0) begin
      $display("limbo_used never checked while lookups held blocks in limbo");
      failed++;
    end
    if (u_dut.u_alloc_chk.failures != 0) begin
      $display("checker reported %0d assertion failures", u_dut.u_alloc_chk.failures);
      failed++;
    end
    $display("longest answers: node %0d, run %0d, abort %0d cycles", node_wait_max, run_wait_max,
             abort_wait_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "allocator tests failed");
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
