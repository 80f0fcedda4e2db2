// Table backdoor for gr_fib testbenches

// Indexes are plain integers, so tables smaller than 2**32 leave bits unread
/* verilator lint_off UNUSEDSIGNAL */
module gr_backdoor;
  import gr_pkg::*;

  // Node high-water marks of levels 1 and up, with empty free lists
  for (genvar level = 1; level < LEVELS; level++) begin : g_mark
    localparam int unsigned COUNT_W = $clog2(NODE_DEPTH[level]) + 1;

    function automatic void store(input int unsigned count);
      dut.u_alloc.g_level[level].g_node.u_node.mark_q   = COUNT_W'(count);
      dut.u_alloc.g_level[level].g_node.u_node.stored_q = '0;
      dut.u_alloc.g_level[level].g_node.u_node.held_q   = '0;
    endfunction

    if (level == LEVELS - 1) begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned count);
        if (target == level) begin
          store(count);
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned count);
        if (target == level) begin
          store(count);
        end else begin
          g_mark[level+1].g_step.visit(target, count);
        end
      endfunction
    end
  end

  // Move the node high-water mark of one level
  // Call it while no command runs. Nodes below the mark count as taken and
  // are never handed out, so the next nodes of that level come from the mark
  // up. The mark is a register of the allocator, which the tile models leave
  // alone, so the macro build has this call too.
  function automatic bit set_node_mark(input int unsigned level, input int unsigned count);
    if (level == 0 || level >= LEVELS || count > NODE_DEPTH[level]) begin
      $error("gr_backdoor: node mark %0d at level %0d is out of range", count, level);
      return 1'b0;
    end
    g_mark[1].g_step.visit(level, count);
    return 1'b1;
  endfunction

`ifdef GR_ASAP7_MACROS
  // Stop any test that loads a table image
  // The tile models hold the tables behind group registers and tile rows,
  // so a build with the macro mapping loads its tables by command only.
  function automatic void no_backdoor(input string call);
    $fatal(1, "gr_backdoor: %s has no backdoor into the tile models", call);
  endfunction

  function automatic void take_run_block(input int unsigned level, input int unsigned base,
                                         input int unsigned words);
    no_backdoor("take_run_block");
  endfunction

  function automatic bit load_allocator(input int unsigned node_count[LEVELS]);
    no_backdoor("load_allocator");
    return 1'b0;
  endfunction

  function automatic void write_root(input logic family, input logic [VRF_W-1:0] vrf,
                                     input node_t node, input root_ext_t ext);
    no_backdoor("write_root");
  endfunction

  function automatic void write_node(input int unsigned level, input int unsigned index,
                                     input node_t node);
    no_backdoor("write_node");
  endfunction

  function automatic void write_run(input int unsigned level, input int unsigned addr,
                                    input run_t word);
    no_backdoor("write_run");
  endfunction

  function automatic void write_next_hop(input int unsigned index,
                                         input logic [NH_DATA_W-1:0] data);
    no_backdoor("write_next_hop");
  endfunction

  function automatic void write_bucket(input int unsigned group, input int unsigned bucket,
                                       input logic [NH_W-1:0] member);
    no_backdoor("write_bucket");
  endfunction
`else

  localparam int unsigned RUN_SLOTS = LEVELS * RUN_BANKS;

  // Run words, one step per level and bank
  // Generate scopes take only constant indexes, so each step stores its own
  // bank and hands the call on to the next step.
  for (genvar slot = 0; slot < RUN_SLOTS; slot++) begin : g_run
    localparam int unsigned LEVEL = slot / RUN_BANKS;
    localparam int unsigned BANK = slot % RUN_BANKS;

    function automatic void store(input int unsigned row, input run_t word);
      dut.g_level[LEVEL].u_pool.g_run_pair[BANK/2].g_lane[0].u_ram.g_banks.g_bank[BANK%2].u_ram.g_flops.mem[row] = word;
      dut.g_level[LEVEL].u_pool.g_run_pair[BANK/2].g_lane[1].u_ram.g_banks.g_bank[BANK%2].u_ram.g_flops.mem[row] = word;
      dut.g_level[LEVEL].u_pool.g_run_bank[BANK].u_ctl.g_flops.mem[row] = word;
    endfunction

    if (slot == RUN_SLOTS - 1) begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned addr,
                                    input run_t word);
        if (level == LEVEL && addr % RUN_BANKS == BANK) begin
          store(addr / RUN_BANKS, word);
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned addr,
                                    input run_t word);
        if (level == LEVEL && addr % RUN_BANKS == BANK) begin
          store(addr / RUN_BANKS, word);
        end else begin
          g_run[slot+1].g_step.visit(level, addr, word);
        end
      endfunction
    end
  end

  // Node words of levels 1 and up, one step per level
  for (genvar level = 1; level < LEVELS; level++) begin : g_node
    if (level == LEVELS - 1) begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned index,
                                    input node_t node);
        if (target == level) begin
          dut.g_level[level].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.u_node_ctl.g_flops.mem[index] = node;
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned index,
                                    input node_t node);
        if (target == level) begin
          dut.g_level[level].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.u_node_ctl.g_flops.mem[index] = node;
        end else begin
          g_node[level+1].g_step.visit(target, index, node);
        end
      endfunction
    end
  end

  // Bucket control copy, one step per bank
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bucket
    if (bank == RUN_BANKS - 1) begin : g_step
      function automatic void visit(input int unsigned addr, input logic [NH_W-1:0] member);
        if (addr % RUN_BANKS == bank) begin
          dut.u_nhop.g_bkt_bank[bank].u_ram.g_flops.mem[addr/RUN_BANKS] = member;
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned addr, input logic [NH_W-1:0] member);
        if (addr % RUN_BANKS == bank) begin
          dut.u_nhop.g_bkt_bank[bank].u_ram.g_flops.mem[addr/RUN_BANKS] = member;
        end else begin
          g_bucket[bank+1].g_step.visit(addr, member);
        end
      endfunction
    end
  end

  // Run words of each level that a loaded table holds, one bit per word
  bit run_taken[LEVELS][];
  logic [MAX_ORDER:0] chunk_orders[];
  int unsigned alloc_faults;

  // Chunk geometry of the buddy allocators
  // Generate loops cannot take their bounds from another module, so these
  // functions repeat the localparams of gr_alloc_buddy. load_allocator
  // compares them with the buddy's own parameters, memories and registers.
  localparam int unsigned CHUNK = 1 << MAX_ORDER;
  localparam int unsigned ORDERS = MAX_ORDER + 1;
  localparam int unsigned MAP_W = 2 * CHUNK - 1;
  localparam int unsigned BANK_LIMIT = 256;

  function automatic int unsigned map_banks(input int unsigned level);
    return (RUN_DEPTH[level] / CHUNK + BANK_LIMIT - 1) / BANK_LIMIT;
  endfunction

  function automatic int unsigned first_bank(input int unsigned level);
    int unsigned first;
    first = 0;
    for (int below = 0; below < level; below++) first += map_banks(below);
    return first;
  endfunction

  function automatic int unsigned bank_level(input int unsigned slot);
    int unsigned level;
    level = 0;
    while (level + 1 < LEVELS && first_bank(level + 1) <= slot) level++;
    return level;
  endfunction

  localparam int unsigned MAP_SLOTS = first_bank(LEVELS - 1) + map_banks(LEVELS - 1);

  // Chunk map rows, one step per level and bank
  // The steps form one flat chain because a chain nested in the per-level
  // scope stops the model compiler with an internal fault.
  for (genvar slot = 0; slot < MAP_SLOTS; slot++) begin : g_map
    localparam int unsigned LEVEL = bank_level(slot);
    localparam int unsigned BANK = slot - first_bank(LEVEL);
    localparam int unsigned CHUNKS = RUN_DEPTH[LEVEL] / CHUNK;
    localparam int unsigned BANK_DEPTH = (map_banks(LEVEL) > 1) ? BANK_LIMIT : CHUNKS;

    localparam int unsigned ROWS = (BANK == map_banks(LEVEL) - 1) ? CHUNKS - BANK * BANK_DEPTH :
        BANK_DEPTH;

    function automatic void store(input int unsigned chunk, input logic [MAP_W-1:0] map);
      if ($size(dut.u_alloc.g_level[LEVEL].u_buddy.g_bank[BANK].u_map.g_flops.mem) != ROWS ||
          $bits(dut.u_alloc.g_level[LEVEL].u_buddy.g_bank[BANK].u_map.g_flops.mem[0]) != MAP_W) begin
        $error("gr_backdoor: chunk map bank %0d of level %0d is of another size", BANK, LEVEL);
        alloc_faults++;
        return;
      end
      dut.u_alloc.g_level[LEVEL].u_buddy.g_bank[BANK].u_map.g_flops.mem[chunk%BANK_DEPTH] = map;
    endfunction

    if (slot == MAP_SLOTS - 1) begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned chunk,
                                    input logic [MAP_W-1:0] map);
        if (level == LEVEL && chunk / BANK_DEPTH == BANK) begin
          store(chunk, map);
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned chunk,
                                    input logic [MAP_W-1:0] map);
        if (level == LEVEL && chunk / BANK_DEPTH == BANK) begin
          store(chunk, map);
        end else begin
          g_map[slot+1].g_step.visit(level, chunk, map);
        end
      endfunction
    end
  end

  // Map bit of a block, as the buddy numbers them
  function automatic int unsigned map_bit(input int unsigned order, input int unsigned index);
    return 2 * CHUNK - 2 * (CHUNK >> order) + index;
  endfunction

  // Free map of one chunk: the largest free blocks, each not merged with its buddy
  // This and the next function are kept out of line, because every inlined
  // copy of their unrolled loops made the testbench C++ larger by megabytes.
  function automatic logic [MAP_W-1:0] chunk_map(input logic [CHUNK-1:0] taken);
    /* verilator no_inline_task */
    bit whole[MAP_W];
    logic [MAP_W-1:0] map;
    for (int index = 0; index < CHUNK; index++) begin
      whole[index] = !taken[index];
    end
    for (int order = 1; order <= MAX_ORDER; order++) begin
      for (int index = 0; index < (CHUNK >> order); index++) begin
        whole[map_bit(order, index)] = whole[map_bit(order-1, 2*index)] &&
            whole[map_bit(order-1, 2*index+1)];
      end
    end
    map = '0;
    for (int order = 0; order <= MAX_ORDER; order++) begin
      for (int index = 0; index < (CHUNK >> order); index++) begin
        map[map_bit(order, index)] = whole[map_bit(order, index)] &&
            (order == MAX_ORDER || !whole[map_bit(order+1, index/2)]);
      end
    end
    return map;
  endfunction

  // Orders that have a free block in a chunk map
  function automatic logic [ORDERS-1:0] map_orders(input logic [MAP_W-1:0] map);
    /* verilator no_inline_task */
    logic [ORDERS-1:0] orders;
    orders = '0;
    for (int order = 0; order <= MAX_ORDER; order++) begin
      for (int index = 0; index < (CHUNK >> order); index++) begin
        if (map[map_bit(order, index)]) orders[order] = 1'b1;
      end
    end
    return orders;
  endfunction

  // Allocator registers of one level, one step per level
  for (genvar level = 0; level < LEVELS; level++) begin : g_alloc
    localparam int unsigned CHUNKS = RUN_DEPTH[level] / CHUNK;
    localparam int unsigned AVAIL_W = (CHUNKS < 64) ? CHUNKS : 64;
    localparam int unsigned AVAIL_WORDS = CHUNKS / AVAIL_W;

    function automatic void load_level();
      logic [ORDERS-1:0][AVAIL_W-1:0] avail;
      logic [ORDERS-1:0][AVAIL_WORDS-1:0] summary;
      int unsigned taken;

      // Refuse a buddy that is working or built to another geometry
      if (dut.u_alloc.g_level[level].u_buddy.busy ||
          dut.u_alloc.g_level[level].u_buddy.CHUNK != CHUNK ||
          dut.u_alloc.g_level[level].u_buddy.BANK_LIMIT != BANK_LIMIT ||
          dut.u_alloc.g_level[level].u_buddy.MAP_BANKS != map_banks(level) ||
          $bits(dut.u_alloc.g_level[level].u_buddy.summary_q) != $bits(summary) ||
          $bits(dut.u_alloc.g_level[level].u_buddy.avail_q) != $bits(avail)) begin
        $error("gr_backdoor: allocator of level %0d is busy or of another size", level);
        alloc_faults++;
        return;
      end

      // Write the availability words from the free orders of each chunk
      summary = '0;
      for (int word = 0; word < AVAIL_WORDS; word++) begin
        avail = '0;
        for (int slot = 0; slot < AVAIL_W; slot++) begin
          for (int order = 0; order <= MAX_ORDER; order++) begin
            avail[order][slot] = chunk_orders[word*AVAIL_W+slot][order];
          end
        end
        dut.u_alloc.g_level[level].u_buddy.u_avail.g_flops.mem[word] = avail;
        for (int order = 0; order <= MAX_ORDER; order++) begin
          summary[order][word] = avail[order] != '0;
        end
      end

      // Count the words in use and drop the delete reserve, which refills from the new maps
      taken = 0;
      for (int word = 0; word < run_taken[level].size(); word++) begin
        taken += 32'(run_taken[level][word]);
      end
      dut.u_alloc.g_level[level].u_buddy.summary_q = summary;
      dut.u_alloc.g_level[level].u_buddy.used_q = (RUN_AW + 1)'(taken);
      dut.u_alloc.g_level[level].u_buddy.reserve_valid_q = '0;
      dut.u_alloc.g_level[level].u_buddy.blocked_q = '0;
      dut.u_alloc.g_level[level].u_buddy.refilled_q = 1'b0;
    endfunction

    if (level == LEVELS - 1) begin : g_step
      function automatic void visit(input int unsigned target);
        if (target == level) begin
          load_level();
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned target);
        if (target == level) begin
          load_level();
        end else begin
          g_alloc[level+1].g_step.visit(target);
        end
      endfunction
    end
  end

  // Mark one run block of a loaded table as taken
  function automatic void take_run_block(input int unsigned level, input int unsigned base,
                                         input int unsigned words);
    if (level >= LEVELS || base + words > RUN_DEPTH[level]) begin
      $error("gr_backdoor: run block %0d+%0d at level %0d is out of range", base, words, level);
      return;
    end
    if (run_taken[level].size() == 0) run_taken[level] = new[RUN_DEPTH[level]];
    for (int word = 0; word < words; word++) run_taken[level][base+word] = 1'b1;
  endfunction

  // Allocator state of a loaded table, every level at once
  // Call it while no command runs. Nodes of level 1 and up are taken from
  // index 0 upwards, as the encoding model places them.
  function automatic bit load_allocator(input int unsigned node_count[LEVELS]);
    logic [CHUNK-1:0] taken;
    logic [MAP_W-1:0] map;
    alloc_faults = 0;
    for (int level = 0; level < LEVELS; level++) begin
      if (run_taken[level].size() == 0) run_taken[level] = new[RUN_DEPTH[level]];

      // Write the chunk maps and keep their free orders
      chunk_orders = new[RUN_DEPTH[level] / CHUNK];
      for (int chunk = 0; chunk < chunk_orders.size(); chunk++) begin
        for (int index = 0; index < CHUNK; index++) taken[index] = run_taken[level][chunk*CHUNK+index];
        map = chunk_map(taken);
        g_map[0].g_step.visit(level, chunk, map);
        chunk_orders[chunk] = map_orders(map);
      end
      g_alloc[0].g_step.visit(level);

      // Set the node marks of levels 1 and up
      if (level == 0) continue;
      if (node_count[level] > NODE_DEPTH[level]) begin
        $error("gr_backdoor: %0d nodes at level %0d exceed the pool", node_count[level], level);
        alloc_faults++;
      end else begin
        g_mark[1].g_step.visit(level, node_count[level]);
      end
    end
    return alloc_faults == 0;
  endfunction

  // Root entry of one VRF and family, level 0
  function automatic void write_root(input logic family, input logic [VRF_W-1:0] vrf,
                                     input node_t node, input root_ext_t ext);
    logic [ROOT_AW-1:0] index;
    index = {family, vrf};
    dut.g_level[0].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = {ext, node};
    dut.g_level[0].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = {ext, node};
    dut.g_level[0].u_pool.u_node_ctl.g_flops.mem[index] = {ext, node};
  endfunction

  // Node word at a level of 1 and up
  function automatic void write_node(input int unsigned level, input int unsigned index,
                                     input node_t node);
    if (level == 0 || level >= LEVELS || index >= NODE_DEPTH[level]) begin
      $error("gr_backdoor: node %0d at level %0d is out of range", index, level);
      return;
    end
    g_node[1].g_step.visit(level, index, node);
  endfunction

  // Run word at a level, by run pool address
  function automatic void write_run(input int unsigned level, input int unsigned addr,
                                    input run_t word);
    if (level >= LEVELS || addr >= RUN_DEPTH[level]) begin
      $error("gr_backdoor: run %0d at level %0d is out of range", addr, level);
      return;
    end
    g_run[0].g_step.visit(level, addr, word);
  endfunction

  // Next-hop entry in both lane copies
  function automatic void write_next_hop(input int unsigned index,
                                         input logic [NH_DATA_W-1:0] data);
    dut.u_nhop.g_lane[0].u_nh_ram.g_flops.mem[index] = data;
    dut.u_nhop.g_lane[1].u_nh_ram.g_flops.mem[index] = data;
  endfunction

  // ECMP bucket in every copy
  function automatic void write_bucket(input int unsigned group, input int unsigned bucket,
                                       input logic [NH_W-1:0] member);
    logic [BUCKET_AW-1:0] addr;
    addr = {GROUP_W'(group), BUCKET_W'(bucket)};
    // Lane copies hold four buckets to a word, one bank per bucket slot
    case (addr[1:0])
      2'd0: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd1: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd2: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      default: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
    endcase
    g_bucket[0].g_step.visit(32'(addr), member);
  endfunction
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */


// The backdoor sets allocator registers between clock edges
`verilator_config
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_node.sv" -match "*'mark_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_node.sv" -match "*'stored_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_node.sv" -match "*'held_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_buddy.sv" -match "*'used_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_buddy.sv" -match "*'refilled_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_buddy.sv" -match "*'reserve_valid_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_buddy.sv" -match "*'blocked_q'"
lint_off -rule MULTIDRIVEN -file "*rtl/alloc/gr_alloc_buddy.sv" -match "*'summary_q'"
