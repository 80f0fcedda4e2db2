// Rule counter unit testbench

module gr_cnt_tb;
  import gr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned INIT_BOUND = 6500;
  // Spec bound from dispatch to completion when the queue has room
  localparam int unsigned READ_BOUND = 16;
  // Increments this many cycles before a dispatch must be in the read
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned HISTORY = 32;

  typedef struct {
    longint packets;
    longint bytes;
  } count_t;

  typedef struct {
    bit                   valid;
    logic [RULE_ID_W-1:0] id;
    logic [15:0]          bytes;
  } inc_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  int errors = 0;
  string test_name = "";

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Device under test
  gr_cmd_if cmd_if ();
  gr_cnt_if cnt_if ();
  gr_csr_if csr_if ();

  gr_cnt u_dut (
      .clk(clk),
      .rst(rst),
      .cmd(cmd_if.engine),
      .inc(cnt_if.cnt),
      .csr(csr_if.cnt)
  );

  // Bookkeeping
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("  ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  task automatic test_begin(input string name);
    test_name = name;
    errors = 0;
    $display("[cycle %0d] start %s", cycle, name);
  endtask

  task automatic test_end();
    if (errors == 0) begin
      tests_passed++;
      $display("[cycle %0d] pass  %s", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[cycle %0d] FAIL  %s (%0d errors)", cycle, test_name, errors);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Reference totals: every increment driven, and every count returned
  count_t sent[int];
  count_t returned[int];
  longint increments = 0;
  inc_t history[HISTORY][LANES];

  function automatic count_t lookup(ref count_t table_ref[int], input int id);
    count_t zero;
    zero.packets = 0;
    zero.bytes = 0;
    return table_ref.exists(id) ? table_ref[id] : zero;
  endfunction

  // Totals of one identifier without its increments of the last few cycles
  function automatic count_t settled(input int id, input int cycles);
    count_t total;
    total = lookup(sent, id);
    for (int age = 0; age < cycles; age++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        inc_t entry;
        entry = history[(int'(cycle) - age + HISTORY) % HISTORY][lane];
        if (entry.valid && (int'(entry.id) == id)) begin
          total.packets -= 1;
          total.bytes -= longint'(entry.bytes);
        end
      end
    end
    return total;
  endfunction

  // Increment driver, one per lane per cycle
  inc_t next_inc[LANES];

  always @(negedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      cnt_if.inc_valid[lane] <= next_inc[lane].valid && !rst;
      cnt_if.inc_id[lane] <= next_inc[lane].id;
      cnt_if.inc_bytes[lane] <= next_inc[lane].bytes;
    end
  end

  // Counter reads
  int cpl_ready_percent = 100;
  bit read_busy = 1'b0;
  int read_id;
  logic [15:0] read_tag = 16'h0;
  longint read_dispatch = -1;
  count_t read_floor;
  int read_latency_max = 0;
  int reads_done = 0;

  // Record the increments of this cycle first, then check reads against them
  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      inc_t entry;
      entry.valid = cnt_if.inc_valid[lane];
      entry.id = cnt_if.inc_id[lane];
      entry.bytes = cnt_if.inc_bytes[lane];
      history[int'(cycle) % HISTORY][lane] = entry;
      if (entry.valid) begin
        count_t total;
        total = lookup(sent, int'(entry.id));
        total.packets += 1;
        total.bytes += longint'(entry.bytes);
        sent[int'(entry.id)] = total;
        increments++;
      end
    end

    if (!rst && cmd_if.cmd_valid && cmd_if.cmd_ready) begin
      read_dispatch = cycle;
      read_floor = settled(read_id, SETTLE_CYCLES);
    end
    if (!rst && cmd_if.cpl_valid && cmd_if.cpl_ready) begin
      cpl_t cpl;
      count_t got;
      count_t total;
      count_t ceiling;
      cpl = cmd_if.cpl_data;
      got.packets = longint'(cpl.data[CNT_PKT_W-1:0]);
      got.bytes = longint'(cpl.data[CNT_PKT_W+:CNT_BYTE_W]);
      total = lookup(returned, read_id);
      total.packets += got.packets;
      total.bytes += got.bytes;
      returned[read_id] = total;
      ceiling = lookup(sent, read_id);
      if ((cpl.tag != read_tag) || (cpl.opcode != OP_CNT_READ) || (cpl.code != ERR_NONE)) begin
        fail($sformatf("completion %h for tag %h", cpl, read_tag));
      end
      if ((total.packets < read_floor.packets) || (total.bytes < read_floor.bytes)) begin
        fail($sformatf("id %0d read leaves out increments: %0d packets %0d bytes returned, %0d %0d due",
                       read_id, total.packets, total.bytes, read_floor.packets, read_floor.bytes));
      end
      if ((total.packets > ceiling.packets) || (total.bytes > ceiling.bytes)) begin
        fail($sformatf("id %0d counted twice: %0d packets %0d bytes returned, %0d %0d sent",
                       read_id, total.packets, total.bytes, ceiling.packets, ceiling.bytes));
      end
      reads_done++;
      read_busy = 1'b0;
    end

    // Latency from dispatch to the first cycle of the completion
    if (!rst && cmd_if.cpl_valid && (read_dispatch >= 0)) begin
      int latency;
      latency = int'(cycle - read_dispatch);
      if (latency > read_latency_max) begin
        read_latency_max = latency;
      end
      if (latency > int'(READ_BOUND)) begin
        fail($sformatf("read of id %0d took %0d cycles", read_id, latency));
      end
      read_dispatch = -1;
    end
  end

  initial begin
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cmd_data = '0;
    cmd_if.cpl_ready = 1'b0;
  end

  always @(negedge clk) begin
    cmd_if.cpl_ready <= ($urandom_range(0, 99) < cpl_ready_percent);
  end

  // Start one read and return at once
  task automatic start_read(input int id);
    while (read_busy) @(negedge clk);
    read_busy = 1'b1;
    read_id = id;
    read_tag = read_tag + 16'd1;
    cmd_if.cmd_data = '0;
    cmd_if.cmd_data.opcode = OP_CNT_READ;
    cmd_if.cmd_data.tag = read_tag;
    cmd_if.cmd_data.acl_rule.id = RULE_ID_W'(id);
    cmd_if.cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_if.cmd_ready);
    @(negedge clk);
    cmd_if.cmd_valid = 1'b0;
  endtask

  task automatic wait_read();
    int waited;
    waited = 0;
    while (read_busy && (waited < 1000)) begin
      @(negedge clk);
      waited++;
    end
    if (read_busy) begin
      fail("read never completed");
      read_busy = 1'b0;
    end
  endtask

  // Stop the traffic, let the pipeline settle, and read every identifier used
  task automatic final_reads();
    int mismatches;
    for (int lane = 0; lane < LANES; lane++) next_inc[lane].valid = 1'b0;
    wait_read();
    wait_cycles(SETTLE_CYCLES);
    foreach (sent[id]) begin
      start_read(id);
      wait_read();
    end
    mismatches = 0;
    foreach (sent[id]) begin
      count_t total;
      total = lookup(returned, id);
      if ((total.packets != sent[id].packets) || (total.bytes != sent[id].bytes)) begin
        mismatches++;
        fail($sformatf("id %0d: reads add up to %0d packets %0d bytes, %0d %0d sent", id,
                       total.packets, total.bytes, sent[id].packets, sent[id].bytes));
      end
    end
    $display("  %0d identifiers, %0d increments, %0d reads, %0d mismatches", sent.size(),
             increments, reads_done, mismatches);
  endtask

  task automatic clear_model();
    sent.delete();
    returned.delete();
    increments = 0;
    reads_done = 0;
  endtask

  // Traffic patterns, one cycle each
  typedef enum int {
    PATTERN_ONE,
    PATTERN_FEW,
    PATTERN_NEAR,
    PATTERN_CYCLE,
    PATTERN_ANY
  } pattern_e;

  int pool[$];

  function automatic int pick(input pattern_e pattern, input int previous);
    case (pattern)
      PATTERN_ONE: return pool[0];
      PATTERN_FEW: return pool[$urandom_range(0, pool.size() - 1)];
      // Mostly repeat one of the last two identifiers to exercise forwarding
      PATTERN_NEAR: begin
        if ($urandom_range(0, 3) != 0) return previous;
        return pool[$urandom_range(0, pool.size() - 1)];
      end
      // Step through the pool, so a lane repeats an identifier every third hit
      PATTERN_CYCLE: begin
        foreach (pool[index]) begin
          if (pool[index] == previous) return pool[(index + 1) % pool.size()];
        end
        return pool[0];
      end
      default: return $urandom_range(0, ACL_RULES - 1);
    endcase
  endfunction

  task automatic run_traffic(input pattern_e pattern, input int cycles, input int read_every,
                             input int valid_percent);
    int previous[LANES];
    int countdown;
    foreach (previous[lane]) previous[lane] = pool[0];
    countdown = read_every;
    for (int step = 0; step < cycles; step++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int id;
        id = pick(pattern, previous[(pattern == PATTERN_CYCLE) ? lane : lane ^ $urandom_range(0, 1)]);
        next_inc[lane].valid = ($urandom_range(0, 99) < valid_percent);
        next_inc[lane].id = RULE_ID_W'(id);
        next_inc[lane].bytes = 16'($urandom_range(0, 3) == 0 ? 16'hffff : $urandom_range(40, 9000));
        previous[lane] = id;
      end
      @(negedge clk);
      countdown--;
      if ((countdown <= 0) && !read_busy) begin
        fork
          start_read(pick(pattern == PATTERN_ANY ? PATTERN_ANY : PATTERN_FEW, pool[0]));
        join_none
        countdown = read_every;
      end
    end
  endtask

  // Reset and sweep
  task automatic reset_and_sweep();
    int sweep_cycles;
    @(negedge clk);
    rst = 1'b1;
    wait_cycles(4);
    rst = 1'b0;
    sweep_cycles = 0;
    while ((csr_if.cnt_init_done !== 1'b1) && (sweep_cycles < 2 * INIT_BOUND)) begin
      if (cmd_if.cmd_ready === 1'b1) begin
        fail("cmd_ready high during the sweep");
      end
      @(negedge clk);
      sweep_cycles++;
    end
    $display("  sweep took %0d cycles", sweep_cycles);
    if (sweep_cycles > int'(INIT_BOUND)) begin
      fail($sformatf("sweep took %0d cycles, bound %0d", sweep_cycles, INIT_BOUND));
    end
  endtask

  // Tests
  task automatic test_init();
    test_begin("initialization sweep");
    reset_and_sweep();
    for (int index = 0; index < 64; index++) begin
      int id;
      id = (index < 8) ? index : $urandom_range(0, ACL_RULES - 1);
      start_read(id);
      wait_read();
      if (lookup(returned, id).packets != 0 || lookup(returned, id).bytes != 0) begin
        fail($sformatf("id %0d not zero after the sweep", id));
      end
    end
    clear_model();
    test_end();
  endtask

  task automatic test_one_rule();
    test_begin("both lanes on one rule every cycle, reads in between");
    pool = {12345};
    run_traffic(PATTERN_ONE, 3000, 23, 100);
    final_reads();
    clear_model();
    test_end();
  endtask

  task automatic test_back_to_back();
    test_begin("back-to-back hits on neighbouring identifiers");
    pool = {0, 1, 8, 9, 16, 4095 * 8, ACL_RULES - 1};
    run_traffic(PATTERN_NEAR, 6000, 11, 100);
    run_traffic(PATTERN_NEAR, 3000, 7, 60);
    final_reads();
    clear_model();
    test_end();
  endtask

  task automatic test_third_back();
    test_begin("each lane repeats an identifier every third cycle");
    pool = {40, 41, 4097};
    run_traffic(PATTERN_CYCLE, 3000, 17, 100);
    pool = {500, 1500, 2500, 3500};
    run_traffic(PATTERN_CYCLE, 3000, 19, 100);
    final_reads();
    clear_model();
    test_end();
  endtask

  task automatic test_many_rules();
    test_begin("both lanes on many rules, reads in between");
    pool.delete();
    for (int index = 0; index < 48; index++) pool.push_back($urandom_range(0, ACL_RULES - 1));
    run_traffic(PATTERN_FEW, 8000, 9, 100);
    run_traffic(PATTERN_ANY, 8000, 13, 100);
    final_reads();
    clear_model();
    test_end();
  endtask

  task automatic test_backpressure();
    test_begin("reads with a slow completion sink");
    pool = {77, 78, 79};
    cpl_ready_percent = 30;
    run_traffic(PATTERN_FEW, 4000, 5, 100);
    cpl_ready_percent = 100;
    final_reads();
    clear_model();
    test_end();
  endtask

  task automatic test_reset_clears();
    int ids[$];
    test_begin("reset in traffic clears every counter");
    pool = {5, 6, 7, 300};
    run_traffic(PATTERN_FEW, 500, 1000000, 100);
    ids = {5, 6, 7, 300};
    for (int lane = 0; lane < LANES; lane++) next_inc[lane].valid = 1'b1;
    reset_and_sweep();
    for (int lane = 0; lane < LANES; lane++) next_inc[lane].valid = 1'b0;
    clear_model();
    wait_cycles(SETTLE_CYCLES);
    foreach (ids[index]) begin
      start_read(ids[index]);
      wait_read();
    end
    foreach (ids[index]) begin
      if ((lookup(returned, ids[index]).packets != 0) || (lookup(returned, ids[index]).bytes != 0)) begin
        fail($sformatf("id %0d kept counts across reset", ids[index]));
      end
    end
    clear_model();
    test_end();
  endtask

  initial begin
    $display("gr_cnt unit test, %0d rule identifiers", ACL_RULES);
    for (int lane = 0; lane < LANES; lane++) next_inc[lane] = '{valid: 1'b0, id: '0, bytes: '0};
    foreach (history[age, lane]) history[age][lane] = '{valid: 1'b0, id: '0, bytes: '0};
    test_init();
    test_one_rule();
    test_back_to_back();
    test_third_back();
    test_many_rules();
    test_backpressure();
    test_reset_clears();
    $display("  longest read: %0d cycles from dispatch to completion", read_latency_max);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "counter tests failed");
    end
    $finish;
  end

endmodule
