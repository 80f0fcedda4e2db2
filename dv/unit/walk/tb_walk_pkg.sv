// Trie level testbench model

package tb_walk_pkg;
  import gr_pkg::*;

  localparam int unsigned NODE_SPACE = 1 << NODE_AW;
  localparam int unsigned RUN_SPACE = 1 << RUN_AW;
  localparam int unsigned ROOT_SPACE = (NODE_AW < ROOT_AW) ? NODE_SPACE : (1 << ROOT_AW);
  localparam int unsigned RANDOM_W = 512;
  localparam int unsigned WORD_CHUNKS = RANDOM_W / 32;

  // Pool contents of the chained levels
  node_t node_mem[LEVELS][int unsigned];
  run_t run_mem[LEVELS][int unsigned];
  root_ext_t root_mem[int unsigned];

  // Pool contents of the free-running level are a hash of the address
  int unsigned synthetic_seed = 32'h5eed_0001;

  // Reads of never-written addresses once checking has started
  int unsigned unmapped_reads = 0;
  bit armed = 1'b0;

  // Stimulus coverage counts
  int unsigned seen_empty_root = 0;
  int unsigned seen_early_hit = 0;
  int unsigned seen_expired = 0;
  int unsigned seen_dense = 0;
  int unsigned seen_sparse = 0;
  int unsigned seen_child_at_last = 0;
  int unsigned seen_empty_leaf = 0;

  // Generator limits
  int unsigned node_budget = 0;
  int unsigned node_count[LEVELS];

  typedef struct {
    logic             family;
    logic [VRF_W-1:0] vrf;
  } root_key_t;

  root_key_t roots[$];

  // Hash helpers
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [RANDOM_W-1:0] hash_bits(input int unsigned salt,
                                                    input int unsigned addr);
    logic [RANDOM_W-1:0] bits;
    for (int chunk = 0; chunk < WORD_CHUNKS; chunk++) begin
      bits[chunk*32+:32] = mix(synthetic_seed ^ mix(addr * 32'h9e37_79b9 + salt) ^ (chunk << 24));
    end
    return bits;
  endfunction

  function automatic logic [RANDOM_W-1:0] random_bits();
    logic [RANDOM_W-1:0] bits;
    for (int chunk = 0; chunk < WORD_CHUNKS; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    return bits;
  endfunction

  function automatic node_t random_node();
    return NODE_W'(random_bits());
  endfunction

  function automatic run_t random_run();
    return RUN_W'(random_bits());
  endfunction

  function automatic root_ext_t random_root();
    return ROOT_EXT_W'(random_bits());
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return (limit == 0) ? 0 : ($urandom() % limit);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // Build a synthetic node word of either format with unordered sparse starts
  function automatic node_t synthetic_node(input int unsigned addr);
    logic [RANDOM_W-1:0] bits;
    logic [RANDOM_W-1:0] thin;
    node_t node;
    bits = hash_bits(1, addr);
    thin = hash_bits(2, addr);
    node = NODE_W'(bits);
    if (!node[NODE_W-1]) begin
      // Thin out half of the bitmaps so short and long counts both occur
      if (thin[NODE_W-2]) begin
        node[FANOUT-1:0] = node[FANOUT-1:0] & thin[FANOUT-1:0];
      end
      node[0] = 1'b1;

      // Keep the head order in its defined range
      node[FANOUT+RUN_AW+:ORDER_W] = ORDER_W'(32'(thin[RANDOM_W-1-:8]) % (MAX_ORDER + 1));
    end
    return node;
  endfunction

  function automatic run_t synthetic_run(input int unsigned addr);
    logic [RANDOM_W-1:0] bits;
    bits = hash_bits(3, addr);
    return RUN_W'(bits);
  endfunction

  // Pool reads
  function automatic node_t read_node(input int unsigned level, input int unsigned addr,
                                      input bit synthetic);
    if (synthetic) begin
      return synthetic_node(addr);
    end
    if (!node_mem[level].exists(addr)) begin
      if (armed) begin
        unmapped_reads++;
        $display("ERROR: level %0d node read of unmapped address %0h", level, addr);
      end
      return random_node();
    end
    return node_mem[level][addr];
  endfunction

  function automatic root_ext_t read_root(input int unsigned addr);
    if (!root_mem.exists(addr)) begin
      if (armed) begin
        unmapped_reads++;
        $display("ERROR: root read of unmapped address %0h", addr);
      end
      return random_root();
    end
    return root_mem[addr];
  endfunction

  function automatic run_t read_run(input int unsigned level, input int unsigned addr,
                                    input bit synthetic);
    if (synthetic) begin
      return synthetic_run(addr);
    end
    if (!run_mem[level].exists(addr)) begin
      if (armed) begin
        unmapped_reads++;
        $display("ERROR: level %0d run read of unmapped address %0h", level, addr);
      end
      return random_run();
    end
    return run_mem[level][addr];
  endfunction

  // Reference lookup
  function automatic int unsigned levels_of(input logic family);
    return family ? LEVELS : V4_LEVELS;
  endfunction

  function automatic logic [STRIDE-1:0] key_slice(input logic [ADDR_W-1:0] dst, input logic family,
                                                  input int unsigned level);
    int unsigned width;
    width = family ? ADDR_W : V4_ADDR_W;
    if (STRIDE * (level + 1) > width) begin
      return '0;
    end
    return STRIDE'(dst >> (width - STRIDE * (level + 1)));
  endfunction

  function automatic int unsigned root_addr(input logic family, input logic [VRF_W-1:0] vrf);
    logic [ROOT_AW-1:0] index;
    logic [NODE_AW-1:0] addr;
    index = {family, vrf};
    addr  = NODE_AW'(index);
    return 32'(addr);
  endfunction

  // Expand a node word into one run word per entry
  function automatic void expand(input node_t node, input int unsigned level, input bit synthetic,
                                 output run_t entries[FANOUT]);
    if (!node[NODE_W-1]) begin
      int unsigned head;
      int unsigned head_size;
      int unsigned tail;
      int unsigned index;
      logic [RUN_AW-1:0] addr;
      head = 32'(node[FANOUT+:RUN_AW]);
      head_size = 1 << 32'(node[FANOUT+RUN_AW+:ORDER_W]);
      tail = 32'(node[FANOUT+RUN_AW+ORDER_W+:RUN_AW]);
      index = 0;
      for (int entry = 0; entry < FANOUT; entry++) begin
        if (entry > 0 && node[entry]) begin
          index++;
        end
        addr = RUN_AW'((index < head_size) ? head + index : tail + index - head_size);
        entries[entry] = read_run(level, 32'(addr), synthetic);
      end
    end else begin
      int unsigned last;
      int unsigned run;
      last = 32'(node[SPARSE_LAST_LSB+:SPARSE_CNT_W]);
      for (int entry = 0; entry < FANOUT; entry++) begin
        run = 0;
        for (int index = 1; index <= last; index++) begin
          if (32'(node[SPARSE_START_LSB+(index-1)*STRIDE+:STRIDE]) <= entry) begin
            run = index;
          end
        end
        entries[entry] = node[run*RUN_W+:RUN_W];
      end
    end
  endfunction

  // One level of the walk
  function automatic lookup_t model_level(input lookup_t token, input int unsigned level,
                                          input bit synthetic);
    lookup_t result;
    node_t node;
    run_t entries[FANOUT];
    run_t found;
    result = token;
    if (level == 0) begin
      root_ext_t root;
      root = read_root(root_addr(token.family, token.vrf));
      node = read_node(0, root_addr(token.family, token.vrf), synthetic);
      result.dflt_valid = root.dflt_valid;
      result.dflt_target = root.dflt_target;
      if (!root.node_valid) begin
        seen_empty_root++;
        result.done = 1'b1;
        result.run  = '0;
        return result;
      end
    end else begin
      if (token.done) begin
        seen_early_hit++;
        return result;
      end
      if (level >= levels_of(token.family)) begin
        seen_expired++;
        result.done = 1'b1;
        result.run  = '0;
        return result;
      end
      node = read_node(level, 32'(token.run.payload[NODE_AW-1:0]), synthetic);
    end
    if (node[NODE_W-1]) begin
      seen_sparse++;
    end else begin
      seen_dense++;
    end
    expand(node, level, synthetic, entries);
    found = entries[key_slice(token.dst, token.family, level)];
    if (found.child && level + 1 < levels_of(token.family)) begin
      result.done = 1'b0;
      result.run  = found;
    end else if (found.child) begin
      seen_child_at_last++;
      result.done = 1'b1;
      result.run  = '0;
    end else begin
      if (found.payload[RUN_PAYLOAD_W-1-:LEN_W] == '0) begin
        seen_empty_leaf++;
      end
      result.done = 1'b1;
      result.run  = found;
    end
    return result;
  endfunction

  // Trie generator
  function automatic int unsigned alloc_node(input int unsigned level);
    int unsigned addr;
    if (node_count[level] >= node_budget || node_mem[level].size() >= NODE_SPACE) begin
      return NODE_SPACE;
    end
    for (int attempt = 0; attempt < 64; attempt++) begin
      addr = random_below(NODE_SPACE);
      if (!node_mem[level].exists(addr)) begin
        node_count[level]++;
        return addr;
      end
    end
    return NODE_SPACE;
  endfunction

  function automatic int unsigned alloc_runs(input int unsigned level, input int unsigned count);
    int unsigned base;
    bit free;
    if (count > RUN_SPACE) begin
      return RUN_SPACE;
    end
    for (int attempt = 0; attempt < 64; attempt++) begin
      base = random_below(RUN_SPACE - count + 1);
      free = 1'b1;
      for (int index = 0; index < count; index++) begin
        if (run_mem[level].exists(base + index)) begin
          free = 1'b0;
        end
      end
      if (free) begin
        return base;
      end
    end
    return RUN_SPACE;
  endfunction

  function automatic run_t make_leaf(input logic family);
    run_t run;
    run = random_run();
    run.child = 1'b0;
    if (chance(12)) begin
      run.payload[RUN_PAYLOAD_W-1-:LEN_W] = '0;
    end else begin
      run.payload[RUN_PAYLOAD_W-1-:LEN_W] = LEN_W'(1 + random_below(family ? ADDR_W : V4_ADDR_W));
    end
    return run;
  endfunction

  // A child word keeps random bits above the node index
  function automatic run_t make_child(input int unsigned index);
    run_t run;
    run = random_run();
    run.child = 1'b1;
    run.payload[NODE_AW-1:0] = NODE_AW'(index);
    return run;
  endfunction

  // Build a node and everything below it, return its word
  function automatic node_t build_node(input int unsigned level, input logic family);
    int unsigned count;
    int unsigned children;
    int unsigned starts[$];
    run_t runs[$];
    bit sparse;
    node_t node;
    int unsigned base;
    int unsigned order;
    int unsigned head_size;
    int unsigned tail;

    // Pick the run count
    if (chance(55)) begin
      count = 1 + random_below(SPARSE_RUNS);
    end else if (chance(10)) begin
      count = FANOUT;
    end else begin
      count = 1 + random_below(FANOUT);
    end
    sparse = (count <= SPARSE_RUNS) && chance(70);

    // Pick distinct sorted starts, entry 0 first
    starts.push_back(0);
    if (count == FANOUT) begin
      for (int entry = 1; entry < FANOUT; entry++) begin
        starts.push_back(entry);
      end
    end else begin
      bit taken[FANOUT];
      for (int entry = 0; entry < FANOUT; entry++) begin
        taken[entry] = 1'b0;
      end
      for (int index = 1; index < count; index++) begin
        int unsigned entry;
        do begin
          entry = 1 + random_below(FANOUT - 1);
        end while (taken[entry]);
        taken[entry] = 1'b1;
      end
      for (int entry = 1; entry < FANOUT; entry++) begin
        if (taken[entry]) begin
          starts.push_back(entry);
        end
      end
    end

    // Fill the runs with leaves and children
    children = (level != 0 && chance(10)) ? 0 : (chance(35) ? 2 : 1);
    for (int index = 0; index < count; index++) begin
      runs.push_back(make_leaf(family));
    end
    if (level + 1 < levels_of(family)) begin
      for (int child = 0; child < children; child++) begin
        int unsigned index;
        int unsigned addr;
        index = random_below(count);
        if (runs[index].child) begin
          continue;
        end
        addr = alloc_node(level + 1);
        if (addr == NODE_SPACE) begin
          break;
        end
        // Reserve the address before recursing
        node_mem[level+1][addr] = '0;
        node_mem[level+1][addr] = build_node(level + 1, family);
        runs[index] = make_child(addr);
      end
    end else if (chance(30)) begin
      runs[random_below(count)] = make_child(random_below(NODE_SPACE));
    end

    // Encode
    if (!sparse) begin
      order = random_below(MAX_ORDER + 1);
      head_size = (count < (1 << order)) ? count : (1 << order);
      base = alloc_runs(level, head_size);
      if (base != RUN_SPACE) begin
        for (int index = 0; index < head_size; index++) begin
          run_mem[level][base+index] = runs[index];
        end
      end
      tail = 0;
      if (base != RUN_SPACE && count > head_size) begin
        tail = alloc_runs(level, count - head_size);
        if (tail == RUN_SPACE) begin
          for (int index = 0; index < head_size; index++) begin
            run_mem[level].delete(base + index);
          end
          base = RUN_SPACE;
        end
      end
      if (base == RUN_SPACE) begin
        sparse = 1'b1;
        while (runs.size() > SPARSE_RUNS) begin
          void'(runs.pop_back());
          void'(starts.pop_back());
        end
        count = runs.size();
      end
    end
    node = random_node();
    if (sparse) begin
      node[NODE_W-1] = 1'b1;
      for (int index = 0; index < count; index++) begin
        node[SPARSE_RUN_LSB+index*RUN_W+:RUN_W] = runs[index];
      end
      for (int index = 1; index < count; index++) begin
        node[SPARSE_START_LSB+(index-1)*STRIDE+:STRIDE] = STRIDE'(starts[index]);
      end
      node[SPARSE_LAST_LSB+:SPARSE_CNT_W] = SPARSE_CNT_W'(count - 1);
    end else begin
      node[NODE_W-1]   = 1'b0;
      node[FANOUT-1:0] = '0;
      for (int index = 0; index < count; index++) begin
        node[starts[index]] = 1'b1;
        if (index >= head_size) begin
          run_mem[level][tail+index-head_size] = runs[index];
        end
      end
      node[FANOUT+:RUN_AW] = RUN_AW'(base);
      node[FANOUT+RUN_AW+:ORDER_W] = ORDER_W'(order);
      node[FANOUT+RUN_AW+ORDER_W+:RUN_AW] = RUN_AW'(tail);
    end
    return node;
  endfunction

  // Build one VRF root of a family
  function automatic void build_root(input logic family, input logic [VRF_W-1:0] vrf,
                                     input bit node_valid);
    root_ext_t   root;
    int unsigned addr;
    addr = root_addr(family, vrf);
    root = random_root();
    root.node_valid = node_valid;
    root.dflt_valid = chance(50);
    root_mem[addr] = root;
    node_mem[0][addr] = root.node_valid ? build_node(0, family) : random_node();
    roots.push_back('{family: family, vrf: vrf});
  endfunction

  function automatic lookup_t random_token();
    logic [RANDOM_W-1:0] bits;
    lookup_t token;
    bits = random_bits();
    token = $bits(lookup_t)'(bits);
    bits = random_bits();
    token.dst = ADDR_W'(bits);
    return token;
  endfunction

  // Key that follows the trie, preferring child entries
  function automatic lookup_t guided_token(input root_key_t root);
    lookup_t token;
    node_t node;
    run_t entries[FANOUT];
    int unsigned width;
    token = random_token();
    token.family = root.family;
    token.vrf = root.vrf;
    width = root.family ? ADDR_W : V4_ADDR_W;
    if (!root_mem[root_addr(root.family, root.vrf)].node_valid || chance(10)) begin
      return token;
    end
    node = node_mem[0][root_addr(root.family, root.vrf)];
    for (int level = 0; level < levels_of(root.family); level++) begin
      int unsigned entry;
      int unsigned picks [$];
      expand(node, level, 1'b0, entries);
      for (int index = 0; index < FANOUT; index++) begin
        if (entries[index].child) begin
          picks.push_back(index);
        end
      end
      if (picks.size() != 0 && chance(90)) begin
        entry = picks[random_below(picks.size())];
      end else begin
        entry = random_below(FANOUT);
      end
      token.dst[width-STRIDE*(level+1)+:STRIDE] = STRIDE'(entry);
      if (!entries[entry].child || level + 1 >= levels_of(root.family)) begin
        break;
      end
      node = node_mem[level+1][32'(entries[entry].payload[NODE_AW-1:0])];
    end
    return token;
  endfunction

endpackage
