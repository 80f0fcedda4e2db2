// Route rebuilder testbench

module tb_build;
  import gr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic             family;
    logic [LEN_W-1:0] len;
    addr_t            prefix;
  } route_key_t;

  typedef enum int {
    LOOKUP_MISS,
    LOOKUP_HIT,
    LOOKUP_DEFAULT
  } lookup_kind_e;

  typedef struct {
    lookup_kind_e kind;
    int           len;
    target_t      target;
  } lookup_res_t;

  logic   clk;
  logic   rst;
  longint cycle;

  gr_cmd_if cmd_if ();
  gr_pool_ctl_if ctl_if[LEVELS] ();
  gr_alloc_if alloc_if ();
  gr_csr_if csr_if ();

  // Design, allocator and pools
  gr_build u_dut (
      .clk  (clk),
      .rst  (rst),
      .cmd  (cmd_if.engine),
      .ctl  (ctl_if),
      .alloc(alloc_if.build),
      .csr  (csr_if.build)
  );

`ifdef GR_TB_ALLOC_MODEL
  tb_build_alloc u_alloc (
      .clk  (clk),
      .rst  (rst),
      .alloc(alloc_if.alloc)
  );
`else
  gr_epoch_if epoch_if ();
  logic lookups_active;

  gr_alloc u_alloc (
      .clk  (clk),
      .rst  (rst),
      .alloc(alloc_if.alloc),
      .epoch(epoch_if.alloc),
      .csr  (csr_if.alloc)
  );

  tb_build_epoch u_epoch (
      .clk   (clk),
      .rst   (rst),
      .active(lookups_active),
      .intake(epoch_if.lkfe),
      .leave (epoch_if.nhop)
  );
`endif

  tb_build_pool u_pool (
      .clk      (clk),
      .rst      (rst),
      .publish  (alloc_if.publish_grant),
      .cpl_valid(cmd_if.cpl_valid),
      .ctl      (ctl_if)
  );

  // Reference model
  target_t routes[route_key_t];
  route_key_t route_list[$];
  logic dflt_valid[int];
  target_t dflt_target[int];

  int passed;
  int failed;
  int test_errors;
  longint cmd_cycles_total;
  int cmd_count;
  int last_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung run
  // Idle time counts whether or not a command is offered, because the
  // completion, limbo and initialization waits have no bound of their own.
  initial begin
    longint last_seen;
    int idle;
    last_seen = -1;
    idle = 0;
    forever begin
      #(10 * 1000);
      if (cmd_count == last_seen) begin
        idle += 1000;
      end else begin
        idle = 0;
      end
      last_seen = cmd_count;
      if (idle > WATCHDOG_CYCLES) begin
        $display("WATCHDOG: no completion for %0d cycles", idle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // Record the retire stream and the granted run blocks
  blk_t retired[$];
  int run_grants;

  always @(posedge clk) begin
    if (alloc_if.retire_valid && alloc_if.retire_ready) retired.push_back(alloc_if.retire_blk);
    if (alloc_if.run_ack && alloc_if.run_ok) run_grants++;
  end

  // Prefix helpers
  function automatic addr_t prefix_mask(bit family, int len);
    addr_t mask;
    int top;
    top  = family ? ADDR_W : V4_ADDR_W;
    mask = '0;
    for (int bit_index = 0; bit_index < top; bit_index++) begin
      if (bit_index >= top - len) begin
        mask[bit_index] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic addr_t host_mask(bit family, int len);
    addr_t all;
    all = family ? '1 : addr_t'(64'hFFFF_FFFF);
    return all & ~prefix_mask(family, len);
  endfunction

  function automatic route_key_t key_of(int vrf, bit family, int len, addr_t prefix);
    route_key_t key;
    key.vrf = VRF_W'(vrf);
    key.family = family;
    key.len = LEN_W'(len);
    key.prefix = prefix & prefix_mask(family, len);
    return key;
  endfunction

  function automatic int root_of(int vrf, bit family);
    return (int'(family) << VRF_W) | vrf;
  endfunction

  // Longest match of the model, up to a length
  function automatic lookup_res_t model_lookup(int vrf, bit family, addr_t addr, int max_len);
    lookup_res_t res;
    res.kind = LOOKUP_MISS;
    res.len = 0;
    res.target = '0;
    for (int len = max_len; len >= 1; len--) begin
      route_key_t key;
      key = key_of(vrf, family, len, addr);
      if (routes.exists(key)) begin
        res.kind = LOOKUP_HIT;
        res.len = len;
        res.target = routes[key];
        return res;
      end
    end
    if (dflt_valid.exists(root_of(vrf, family)) && dflt_valid[root_of(vrf, family)]) begin
      res.kind   = LOOKUP_DEFAULT;
      res.target = dflt_target[root_of(vrf, family)];
    end
    return res;
  endfunction

  // Walk the pool image as a lookup does
  function automatic lookup_res_t trie_lookup(int vrf, bit family, addr_t addr);
    lookup_res_t res;
    root_ext_t ext;
    node_t node;
    run_t run;
    int level;
    ext = u_pool.get_root(longint'(root_of(vrf, family)));
    res.kind = LOOKUP_MISS;
    res.len = 0;
    res.target = '0;
    run = run_leaf('0, '0);
    if (ext.node_valid) begin
      node  = u_pool.get_node(0, longint'(root_of(vrf, family)));
      level = 0;
      forever begin
        logic [STRIDE-1:0] entry;
        entry = level_slice(addr, family, level);
        if (node_is_sparse(node)) begin
          int index;
          index = 0;
          for (int run_index = 1; run_index <= int'(sparse_last(node)); run_index++) begin
            if (sparse_start(node, run_index) <= entry) begin
              index = run_index;
            end
          end
          run = sparse_run(node, index);
        end else begin
          int count;
          count = 0;
          for (int bit_index = 0; bit_index <= int'(entry); bit_index++) begin
            count += int'(dense_bitmap(node) [bit_index]);
          end
          run = u_pool.get_run(level, longint'(dense_run_addr(node, STRIDE'(count - 1))));
        end
        if (!run.child) begin
          break;
        end
        if (level + 1 >= int'(family_levels(family))) begin
          run = run_leaf('0, '0);
          break;
        end
        level++;
        node = u_pool.get_node(level, longint'(run_as_child(run)));
      end
    end
    if (run_as_leaf(run).len != '0) begin
      res.kind = LOOKUP_HIT;
      res.len = int'(run_as_leaf(run).len);
      res.target = run_as_leaf(run).target;
    end else if (ext.dflt_valid) begin
      res.kind   = LOOKUP_DEFAULT;
      res.target = ext.dflt_target;
    end
    return res;
  endfunction

  function automatic bit same_result(lookup_res_t a, lookup_res_t b);
    if (a.kind != b.kind) return 1'b0;
    if (a.kind == LOOKUP_MISS) return 1'b1;
    if (a.kind == LOOKUP_DEFAULT) return a.target == b.target;
    return (a.len == b.len) && (a.target == b.target);
  endfunction

  function automatic string res_text(lookup_res_t res);
    return $sformatf("%s len %0d target %0d/%0d", res.kind.name(), res.len, res.target.ecmp,
                     res.target.index);
  endfunction

  function automatic void check_addr(int vrf, bit family, addr_t addr);
    lookup_res_t expect_res;
    lookup_res_t got;
    expect_res = model_lookup(vrf, family, addr, family ? ADDR_W : V4_ADDR_W);
    got = trie_lookup(vrf, family, addr);
    if (!same_result(expect_res, got)) begin
      test_errors++;
      if (test_errors <= 10) begin
        $display("  MISMATCH vrf %0d family %0d addr %h: expected %s, got %s", vrf, family, addr,
                 res_text(expect_res), res_text(got));
      end
    end
  endfunction

  function automatic addr_t random_addr(bit family);
    addr_t addr;
    addr = {$urandom, $urandom, $urandom, $urandom};
    return family ? addr : (addr & addr_t'(64'hFFFF_FFFF));
  endfunction

  // Probe a prefix at its ends, inside it and just outside it
  function automatic void check_prefix(int vrf, bit family, int len, addr_t prefix);
    addr_t base;
    addr_t last;
    addr_t top;
    base = prefix & prefix_mask(family, len);
    last = base | host_mask(family, len);
    top  = family ? '1 : addr_t'(64'hFFFF_FFFF);
    check_addr(vrf, family, base);
    check_addr(vrf, family, last);
    check_addr(vrf, family, base | (random_addr(family) & host_mask(family, len)));
    if (base != '0) check_addr(vrf, family, base - 1'b1);
    if (last != top) check_addr(vrf, family, last + 1'b1);
  endfunction

  function automatic void check_vrf(int vrf, bit family, int samples);
    int count;
    count = 0;
    foreach (route_list[item]) begin
      if (int'(route_list[item].vrf) == vrf && route_list[item].family == family) begin
        if (samples < 0 || $urandom_range(route_list.size()) < samples) begin
          check_prefix(vrf, family, int'(route_list[item].len), route_list[item].prefix);
        end
      end
    end
    for (int probe = 0; probe < 32; probe++) begin
      check_addr(vrf, family, random_addr(family));
    end
  endfunction

  // Structural audit of every reachable node
  int audit_nodes;
  int reach[longint];
  int run_owner[longint];

  // Block sizes of a run array, worked out apart from the package helpers
  function automatic int expect_head_size(int count);
    int size;
    size = 1;
    while (size * 2 <= count) size *= 2;
    return size;
  endfunction

  function automatic int expect_tail_size(int count);
    int rest;
    int size;
    rest = count - expect_head_size(count);
    if (rest == 0) return 0;
    size = 1;
    while (size < rest) size *= 2;
    return size;
  endfunction

  function automatic int log2_of(int size);
    int order;
    order = 0;
    while ((1 << order) < size) order++;
    return order;
  endfunction

  // Claim the words of a reachable run block
  function automatic void claim_run(int level, longint index, longint base, int order,
                                    string role);
    longint key;
    key = (longint'(1) << 40) | (longint'(level) << 32) | base;
    if (base % (longint'(1) << order) != 0) begin
      test_errors++;
      $display("  AUDIT level %0d node %0d: %s block %0d not aligned to %0d words", level, index,
               role, base, 1 << order);
    end
    if (reach.exists(key)) begin
      test_errors++;
      $display("  AUDIT level %0d node %0d: %s block %0d reached twice", level, index, role, base);
    end
    reach[key] = order;
    for (longint word = base; word < base + (longint'(1) << order); word++) begin
      longint word_key;
      word_key = (longint'(level) << 32) | word;
      if (run_owner.exists(word_key)) begin
        test_errors++;
        $display("  AUDIT level %0d: run word %0d shared by nodes %0d and %0d", level, word,
                 run_owner[word_key], index);
      end
      run_owner[word_key] = int'(index);
    end
  endfunction

  function automatic void audit_node(int level, longint index, node_t node, bit family);
    run_t entries[FANOUT];
    int   runs;
    runs = 0;
    audit_nodes++;
    if (node_is_sparse(node)) begin
      int last;
      last = int'(sparse_last(node));
      for (int run_index = 2; run_index <= last; run_index++) begin
        if (sparse_start(node, run_index) <= sparse_start(node, run_index - 1)) begin
          test_errors++;
          $display("  AUDIT level %0d node %0d: sparse starts not increasing", level, index);
        end
      end
      if (last >= 1 && sparse_start(node, 1) == '0) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: sparse run 1 starts at 0", level, index);
      end
      for (int entry = 0; entry < FANOUT; entry++) begin
        int run_index;
        run_index = 0;
        for (int candidate = 1; candidate <= last; candidate++) begin
          if (int'(sparse_start(node, candidate)) <= entry) run_index = candidate;
        end
        entries[entry] = sparse_run(node, run_index);
      end
    end else begin
      int count;
      int order;
      int head_size;
      int tail_size;
      count = 0;
      if (!dense_bitmap(node) [0]) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: bitmap bit 0 clear", level, index);
      end
      for (int entry = 0; entry < FANOUT; entry++) begin
        count += int'(dense_bitmap(node) [entry]);
        entries[entry] = u_pool.get_run(level, longint'(dense_run_addr(node, STRIDE'(count - 1))));
      end
      if (count <= SPARSE_RUNS) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: dense node of %0d runs", level, index, count);
      end
      order = int'(dense_order(node));
      head_size = expect_head_size(count);
      tail_size = expect_tail_size(count);
      if ((1 << order) != head_size) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: head of %0d words for %0d runs, expected %0d", level,
                 index, 1 << order, count, head_size);
      end
      claim_run(level, index, longint'(dense_head(node)), order, "head");
      if (tail_size != 0) begin
        claim_run(level, index, longint'(dense_tail(node)), log2_of(tail_size), "tail");
      end
    end
    for (int entry = 0; entry < FANOUT; entry++) begin
      if (entry == 0 || entries[entry] != entries[entry-1]) runs++;
      if (node_is_sparse(node) && entry > 0 && entries[entry] == entries[entry-1]) begin
        for (int candidate = 1; candidate <= int'(sparse_last(node)); candidate++) begin
          if (int'(sparse_start(node, candidate)) == entry) begin
            test_errors++;
            $display("  AUDIT level %0d node %0d: runs not maximal at %0d", level, index, entry);
          end
        end
      end
      if (!node_is_sparse(
              node
          ) && entry > 0 && dense_bitmap(
              node
          ) [entry] && entries[entry] == entries[entry-1]) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: runs not maximal at %0d", level, index, entry);
      end
      if (!entries[entry].child && int'(run_as_leaf(
              entries[entry]
          ).len) > STRIDE * (level + 1)) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: leaf too long at %0d", level, index, entry);
      end
    end
    if (runs == 1 && !entries[0].child) begin
      if ((level == 0 && run_as_leaf(
              entries[0]
          ).len == '0) || (level > 0 && int'(run_as_leaf(
              entries[0]
          ).len) <= STRIDE * level)) begin
        test_errors++;
        $display("  AUDIT level %0d node %0d: node should have collapsed", level, index);
      end
    end
    if (node_is_sparse(node) && runs != int'(sparse_last(node)) + 1) begin
      test_errors++;
      $display("  AUDIT level %0d node %0d: sparse node with repeated runs", level, index);
    end
    for (int entry = 0; entry < FANOUT; entry++) begin
      if (entries[entry].child) begin
        longint child;
        longint child_key;
        child = longint'(run_as_child(entries[entry]));
        child_key = (longint'(level + 1) << 32) | child;
        if (level + 1 >= int'(family_levels(family))) begin
          test_errors++;
          $display("  AUDIT level %0d node %0d: child below the last level", level, index);
        end else if (reach.exists(child_key)) begin
          test_errors++;
          $display("  AUDIT level %0d: node %0d reached twice", level + 1, child);
        end else begin
          reach[child_key] = 0;
          audit_node(level + 1, child, u_pool.get_node(level + 1, child), family);
        end
      end
    end
  endfunction

  // Occupancy as the allocator reports it
  function automatic int level_nodes(int level);
`ifdef GR_TB_ALLOC_MODEL
    return u_alloc.node_used[level];
`else
    return int'(csr_if.node_used[level]);
`endif
  endfunction

  function automatic int level_runs(int level);
`ifdef GR_TB_ALLOC_MODEL
    return u_alloc.run_used[level];
`else
    return int'(csr_if.run_used[level]);
`endif
  endfunction

  // Compare reachable blocks with the allocator's live blocks
  function automatic void audit_all();
`ifdef GR_TB_ALLOC_MODEL
    int live_outside;
`endif
    reach.delete();
    run_owner.delete();
    audit_nodes = 0;
    for (int family = 0; family < 2; family++) begin
      for (int vrf = 0; vrf < (1 << VRF_W); vrf++) begin
        root_ext_t ext;
        ext = u_pool.get_root(longint'(root_of(vrf, family[0])));
        if (ext.node_valid) begin
          audit_node(0, longint'(root_of(vrf, family[0])), u_pool.get_node(
                     0, longint'(root_of(vrf, family[0]))), family[0]);
        end
      end
    end
    if (alloc_if.limbo_empty) begin
      for (int level = 1; level < LEVELS; level++) begin
        int nodes;
        int words;
        nodes = 0;
        words = 0;
        foreach (reach[key]) begin
          if (int'((key >> 32) & 255) == level) begin
            if (key[40]) words += 1 << reach[key];
            else nodes++;
          end
        end
        if (nodes != level_nodes(level) || words != level_runs(level)) begin
          test_errors++;
          $display("  AUDIT level %0d: %0d nodes and %0d run words reachable, %0d and %0d used",
                   level, nodes, words, level_nodes(level), level_runs(level));
        end
      end
    end
`ifdef GR_TB_ALLOC_MODEL
    foreach (reach[key]) begin
      if (!u_alloc.live.exists(key)) begin
        test_errors++;
        $display("  AUDIT reachable block %h is not allocated", key);
      end else if (u_alloc.live[key] != reach[key] && key[40]) begin
        test_errors++;
        $display("  AUDIT reachable run block %h has order %0d, allocated %0d", key, reach[key],
                 u_alloc.live[key]);
      end
    end
    live_outside = 0;
    foreach (u_alloc.live[key]) begin
      if (!reach.exists(key)) live_outside++;
    end
    if (live_outside != u_alloc.limbo.size()) begin
      test_errors++;
      $display("  AUDIT %0d live blocks unreachable, limbo holds %0d", live_outside,
               u_alloc.limbo.size());
    end
    audit_partition();
`endif
  endfunction

`ifdef GR_TB_ALLOC_MODEL
  // Reachable, limbo and free blocks must tile every pool exactly
  function automatic void audit_partition();
    for (int level = 0; level < LEVELS; level++) begin
      bit node_seen[longint];
      bit word_seen[longint];
      int duplicates;
      longint words;
      duplicates = 0;
      words = 0;
      foreach (reach[key]) begin
        if (int'((key >> 32) & 255) == level) begin
          if (key[40]) begin
            for (longint word = key & 32'hFFFF_FFFF;
                 word < (key & 32'hFFFF_FFFF) + (longint'(1) << reach[key]); word++) begin
              if (word_seen.exists(word)) duplicates++;
              word_seen[word] = 1'b1;
              words++;
            end
          end else begin
            if (node_seen.exists(key & 32'hFFFF_FFFF)) duplicates++;
            node_seen[key&32'hFFFF_FFFF] = 1'b1;
          end
        end
      end
      foreach (u_alloc.limbo[item]) begin
        blk_t blk;
        blk = u_alloc.limbo[item];
        if (int'(blk.level) != level) continue;
        if (blk.kind == BLK_RUN) begin
          for (longint word = longint'(blk.addr); word < longint'(blk.addr) + (1 << blk.order);
               word++) begin
            if (word_seen.exists(word)) duplicates++;
            word_seen[word] = 1'b1;
            words++;
          end
        end else begin
          if (node_seen.exists(longint'(blk.addr))) duplicates++;
          node_seen[longint'(blk.addr)] = 1'b1;
        end
      end
      foreach (u_alloc.node_free[level][item]) begin
        if (node_seen.exists(longint'(u_alloc.node_free[level][item]))) duplicates++;
        node_seen[longint'(u_alloc.node_free[level][item])] = 1'b1;
      end
      for (int order = 0; order <= MAX_ORDER; order++) begin
        foreach (u_alloc.run_free[level][order][item]) begin
          longint base;
          base = longint'(u_alloc.run_free[level][order][item]);
          for (longint word = base; word < base + (longint'(1) << order); word++) begin
            if (word_seen.exists(word)) duplicates++;
            word_seen[word] = 1'b1;
            words++;
          end
        end
      end
      foreach (word_seen[word]) begin
        if (word >= longint'(u_alloc.run_next[level])) duplicates++;
      end
      if (duplicates != 0) begin
        test_errors++;
        $display("  AUDIT level %0d: %0d words or nodes held twice or outside the pool",
                 level, duplicates);
      end
      if (words != longint'(u_alloc.run_next[level]) ||
          node_seen.num() != u_alloc.node_next[level]) begin
        test_errors++;
        $display("  AUDIT level %0d: %0d of %0d run words and %0d of %0d nodes accounted for",
                 level, words, u_alloc.run_next[level], node_seen.num(),
                 u_alloc.node_next[level]);
      end
    end
  endfunction
`endif

  // Send one command and wait for its completion
  task automatic send(input opcode_e opcode, input int vrf, input bit family, input int len,
                      input addr_t prefix, input target_t target, input int cover_len,
                      output cpl_t cpl);
    cmd_t   command;
    longint start;
    command = '0;
    command.opcode = opcode;
    command.tag = TAG_W'($urandom);
    command.vrf = VRF_W'(vrf);
    command.family = family;
    command.len = LEN_W'(len);
    command.target = target;
    command.cover_len = LEN_W'(cover_len);
    command.prefix = prefix | (random_addr(family) & host_mask(family, len));
    @(negedge clk);
    cmd_if.cmd_valid = 1'b1;
    cmd_if.cmd_data  = command;
    while (!cmd_if.cmd_ready) @(negedge clk);
    start = cycle + 1;
    @(negedge clk);
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cmd_data  = cmd_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    forever begin
      cmd_if.cpl_ready = ($urandom_range(3) != 0);
      if (cmd_if.cpl_valid && cmd_if.cpl_ready) break;
      @(negedge clk);
    end
    cpl = cmd_if.cpl_data;
    last_cycles = int'(cycle + 1 - start);
    cmd_count++;
    @(negedge clk);
    cmd_if.cpl_ready = 1'b0;
    if (cpl.tag != command.tag || cpl.opcode != opcode) begin
      test_errors++;
      $display("  completion tag or opcode wrong");
    end
  endtask

  // Route add through the design and the model
  task automatic add_route(input int vrf, input bit family, input int len, input addr_t prefix,
                           input target_t target, input error_e expect_code = ERR_NONE);
    cpl_t cpl;
    route_key_t key;
    send(OP_ROUTE_ADD, vrf, family, len, prefix, target, 0, cpl);
    if (cpl.code != expect_code) begin
      test_errors++;
      $display("  add vrf %0d family %0d %h/%0d: code %0d, expected %0d", vrf, family, prefix, len,
               cpl.code, expect_code);
    end
    if (cpl.code != ERR_NONE) return;
    if (len == 0) begin
      dflt_valid[root_of(vrf, family)]  = 1'b1;
      dflt_target[root_of(vrf, family)] = target;
      return;
    end
    key = key_of(vrf, family, len, prefix);
    if (!routes.exists(key)) route_list.push_back(key);
    routes[key] = target;
    if ($test$plusargs("check_all")) begin
      check_vrf(vrf, family, -1);
      if (test_errors != 0) $display("  errors after command %0d", cmd_count);
    end
  endtask

  // Route delete with the covering route from the model
  task automatic del_route(input int vrf, input bit family, input int len, input addr_t prefix,
                           input int expect_no_change = -1, input error_e expect_code = ERR_NONE);
    cpl_t cpl;
    route_key_t key;
    lookup_res_t covering;
    if (len == 0) begin
      send(OP_ROUTE_DEL, vrf, family, 0, '0, '0, 0, cpl);
    end else begin
      covering = model_lookup(vrf, family, prefix, len - 1);
      if (covering.kind != LOOKUP_HIT) begin
        covering.len = 0;
        covering.target = '0;
      end
      send(OP_ROUTE_DEL, vrf, family, len, prefix, covering.target, covering.len, cpl);
    end
    if (cpl.code != expect_code) begin
      test_errors++;
      $display("  delete vrf %0d family %0d %h/%0d: code %0d, expected %0d", vrf, family, prefix,
               len, cpl.code, expect_code);
    end
    if (expect_no_change >= 0 && cpl.no_change != expect_no_change[0]) begin
      test_errors++;
      $display("  delete vrf %0d family %0d %h/%0d: no_change %0d, expected %0d", vrf, family,
               prefix, len, cpl.no_change, expect_no_change);
    end
    if (cpl.code != ERR_NONE) return;
    if (len == 0) begin
      dflt_valid[root_of(vrf, family)] = 1'b0;
      return;
    end
    key = key_of(vrf, family, len, prefix);
    if (routes.exists(key)) begin
      routes.delete(key);
      foreach (route_list[item]) begin
        if (route_list[item] == key) begin
          route_list.delete(item);
          break;
        end
      end
    end
  endtask

  function automatic target_t nh(int index);
    target_t target;
    target.ecmp  = 1'b0;
    target.index = NH_W'(index);
    return target;
  endfunction

  function automatic addr_t v4(int a, int b, int c, int d);
    return addr_t'({8'(a), 8'(b), 8'(c), 8'(d)});
  endfunction

  function automatic addr_t v6(logic [15:0] w0, logic [15:0] w1, logic [15:0] w2,
                               logic [15:0] w3 = 0);
    return {w0, w1, w2, w3, 64'h0};
  endfunction

  // Test bookkeeping
  task automatic begin_test(input string name);
    test_errors = 0;
    $display("[%0t] test %s", $time, name);
  endtask

  task automatic end_test(input string name);
    if (u_pool.errors != 0) begin
      test_errors += u_pool.errors;
      u_pool.errors = 0;
    end
`ifdef GR_TB_ALLOC_MODEL
    if (u_alloc.errors != 0) begin
      test_errors += u_alloc.errors;
      u_alloc.errors = 0;
    end
`endif
    if (test_errors == 0) begin
      passed++;
      $display("[%0t] PASS %s", $time, name);
    end else begin
      failed++;
      $display("[%0t] FAIL %s (%0d errors)", $time, name, test_errors);
    end
  endtask

  // Wipe the tables between tests
  task automatic reset_dut();
    rst = 1'b1;
    csr_if.init_done = 1'b0;
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cpl_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    u_pool.clear();
    routes.delete();
    route_list.delete();
    dflt_valid.delete();
    dflt_target.delete();
    repeat (8) @(negedge clk);
`ifndef GR_TB_ALLOC_MODEL
    while (!csr_if.alloc_init_done) @(negedge clk);
    lookups_active = 1'b1;
`endif
    csr_if.init_done = 1'b1;
  endtask

  `include "tb_build_tests.svh"

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    cmd_count = 0;
    cmd_cycles_total = 0;
    run_tests();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "failures");
    end
    $finish;
  end

endmodule
