// ACL classifier unit testbench

module gr_acl_tb;
  import gr_pkg::*;

  // Helpers take whole structures and use some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned RES_CYCLES = WALK_CYCLES;
  localparam int unsigned SAMPLE_CYCLES = gr_acl_pkg::ACL_SAMPLE_CYCLES;
  localparam int unsigned WAYS = 2;
  localparam int unsigned V6_W = ADDR_W;
  localparam int unsigned PORT_MAX = (1 << KEY_PORT_W) - 1;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Placement of a rule in the model
  typedef struct {
    acl_rule_t   rule;
    slot_state_e state;
    bit          gen;
    int          table_index;
    bit          in_stash;
    int          way;
    int          bucket;
    int          slot;
  } entry_t;

  // Lookup in flight, with its result under either committed generation
  // The exact result is the one of the tables as they stand in the lookup's
  // snapshot cycle.
  typedef struct {
    longint   cycle;
    key_t     key;
    bit       gen;
    bit       either;
    bit       exact_only;
    bit       sampled;
    acl_res_t result[2];
    acl_res_t exact;
  } lookup_t;

  // Bucket or stash write on its way to the lane copies and the stash
  typedef struct {
    longint               land;
    bit                   stash;
    bit                   all;
    int                   table_index;
    int                   way;
    int                   bucket;
    acl_bucket_t          data;
    int                   slot;
    acl_slot_t            entry;
  } landing_t;

  typedef struct {
    longint               cycle;
    logic [RULE_ID_W-1:0] id;
    logic [15:0]          bytes;
  } count_t;

  logic clk;
  logic rst;
  longint cycle;
  int errors;
  int passed;
  int failed;
  int checked;

  gr_acl_key_if key_if ();
  gr_acl_tbl_if tbl_if ();
  gr_acl_res_if res_if ();
  gr_cnt_if cnt_if ();

  gr_acl u_dut (
      .clk(clk),
      .rst(rst),
      .key(key_if.acl),
      .tbl(tbl_if.acl),
      .res(res_if.acl),
      .cnt(cnt_if.acl)
  );

  // Model of the tables
  entry_t entries[$];
  acl_bucket_t shadow[ACL_TABLES][WAYS][ACL_BUCKETS];
  acl_tuple_t tuples[ACL_TABLES];
  bit model_gen;
  int next_id;

  // Lane copies as the tiles hold them, with the writes not yet landed
  acl_bucket_t tiles[ACL_TABLES][WAYS][ACL_BUCKETS];
  acl_slot_t stash_flops[ACL_TABLES][ACL_STASH];
  landing_t landing[$];
  bit exact_only;
  int exact_checked;

  // Lookups waiting for their result and their increment
  lookup_t pending[LANES][$];
  count_t counts[LANES][$];
  longint flip_cycle;
  bit flip_gen;
  bit lane_new_seen[LANES];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("FAIL watchdog");
    $fatal(1, "watchdog expired");
  end

  // Independent hash: serial CRC, most significant bit first
  function automatic logic [31:0] crc_serial(input logic [ACL_HASH_W-1:0] data);
    logic [31:0] crc;
    logic feedback;
    crc = 32'hFFFF_FFFF;
    for (int index = ACL_HASH_W - 1; index >= 0; index--) begin
      feedback = crc[31] ^ data[index];
      crc = crc << 1;
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic int family_width(input bit family);
    return family ? V6_W : V4_ADDR_W;
  endfunction

  // Keep the leading len bits of a family's address
  function automatic logic [ADDR_W-1:0] cut(input logic [ADDR_W-1:0] addr, input bit family,
                                             input int len);
    logic [ADDR_W-1:0] kept;
    int width;
    width = family_width(family);
    kept = '0;
    for (int index = 0; index < len && index < width; index++) begin
      kept[width-1-index] = addr[width-1-index];
    end
    return kept;
  endfunction

  function automatic logic [ACL_FOLD_W-1:0] fold(input logic [ADDR_W-1:0] addr);
    logic [ACL_FOLD_W-1:0] folded;
    folded = '0;
    for (int word = 0; word < ADDR_W / ACL_FOLD_W; word++) begin
      folded = folded ^ addr[word*ACL_FOLD_W+:ACL_FOLD_W];
    end
    return folded;
  endfunction

  function automatic int bucket_of(input acl_tuple_t tuple, input acl_rule_t rule, input int way);
    logic [ACL_HASH_W-1:0] data;
    logic [31:0] crc;
    longint half;
    data = {
      rule.vrf,
      tuple.family,
      fold(cut(rule.src, tuple.family, int'(tuple.src_len))),
      fold(cut(rule.dst, tuple.family, int'(tuple.dst_len))),
      tuple.protocol_exact ? rule.protocol : 8'd0,
      tuple.sport_exact ? rule.sport_lo : KEY_PORT_W'(0),
      tuple.dport_exact ? rule.dport_lo : KEY_PORT_W'(0)
    };
    crc = crc_serial(data);
    half = (way != 0) ? longint'(crc[31:16]) : longint'(crc[15:0]);
    return int'((half * ACL_BUCKETS) >> 16);
  endfunction

  // Rule match written from the classification rules
  function automatic bit rule_hits(input acl_rule_t rule, input key_t key);
    int width;
    width = family_width(rule.family);
    if (rule.vrf != key.vrf || rule.family != key.family) return 0;
    for (int index = 0; index < int'(rule.src_len) && index < width; index++) begin
      if (key.src[width-1-index] != rule.src[width-1-index]) return 0;
    end
    for (int index = 0; index < int'(rule.dst_len) && index < width; index++) begin
      if (key.dst[width-1-index] != rule.dst[width-1-index]) return 0;
    end
    if (key.src_port < rule.sport_lo || key.src_port > rule.sport_hi) return 0;
    if (key.dst_port < rule.dport_lo || key.dst_port > rule.dport_hi) return 0;
    if (!rule.protocol_any && rule.protocol != key.protocol) return 0;
    if (!rule.dscp_any && rule.dscp != key.dscp) return 0;
    if (!rule.prio_any && rule.prio != key.prio) return 0;
    return 1;
  endfunction

  function automatic bit visible(input entry_t entry, input bit gen);
    case (entry.state)
      SLOT_LIVE: return 1;
      SLOT_INS: return entry.gen == gen;
      SLOT_DEL: return entry.gen != gen;
      default: return 0;
    endcase
  endfunction

  // Linear search over the installed rules
  function automatic acl_res_t search(input key_t key, input bit gen);
    acl_res_t best;
    logic [RULE_PRIO_W-1:0] best_rank;
    best = '0;
    best_rank = '0;
    foreach (entries[index]) begin
      if (visible(entries[index], gen) && rule_hits(entries[index].rule, key)) begin
        if (!best.hit || entries[index].rule.rank > best_rank ||
            (entries[index].rule.rank == best_rank && entries[index].rule.id < best.rule_id)) begin
          best.hit = 1'b1;
          best.action = entries[index].rule.action;
          best.target = entries[index].rule.target;
          best.tclass = entries[index].rule.tclass;
          best.rule_id = entries[index].rule.id;
          best_rank = entries[index].rule.rank;
        end
      end
    end
    return best;
  endfunction

  // Bucket of a key under a tuple, from the same independent hash
  function automatic int key_bucket(input acl_tuple_t tuple, input key_t key, input int way);
    acl_rule_t rule;
    rule = '0;
    rule.vrf = key.vrf;
    rule.src = key.src;
    rule.dst = key.dst;
    rule.protocol = key.protocol;
    rule.sport_lo = key.src_port;
    rule.dport_lo = key.dst_port;
    return bucket_of(tuple, rule, way);
  endfunction

  function automatic bit slot_visible(input acl_slot_t slot, input bit gen);
    case (slot.state)
      SLOT_LIVE: return 1;
      SLOT_INS: return slot.gen == gen;
      SLOT_DEL: return slot.gen != gen;
      default: return 0;
    endcase
  endfunction

  // Best rule among the key's buckets in the tiles and the stash of this cycle
  function automatic acl_res_t snapshot_search(input key_t key);
    acl_res_t best;
    logic [RULE_PRIO_W-1:0] best_rank;
    acl_slot_t candidates[$];
    bit gen;
    gen = tbl_if.committed_gen;
    best = '0;
    best_rank = '0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      candidates.delete();
      for (int way = 0; way < WAYS; way++) begin
        int bucket;
        bucket = key_bucket(tuples[table_index], key, way);
        for (int slot = 0; slot < ACL_SLOTS; slot++) begin
          candidates.push_back(tiles[table_index][way][bucket][slot]);
        end
      end
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        candidates.push_back(stash_flops[table_index][entry]);
      end
      foreach (candidates[index]) begin
        if (slot_visible(candidates[index], gen) && rule_hits(candidates[index].rule, key)) begin
          if (!best.hit || candidates[index].rule.rank > best_rank ||
              (candidates[index].rule.rank == best_rank &&
               candidates[index].rule.id < best.rule_id)) begin
            best.hit = 1'b1;
            best.action = candidates[index].rule.action;
            best.target = candidates[index].rule.target;
            best.tclass = candidates[index].rule.tclass;
            best.rule_id = candidates[index].rule.id;
            best_rank = candidates[index].rule.rank;
          end
        end
      end
    end
    return best;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    logic [ADDR_W-1:0] addr;
    for (int word = 0; word < (ADDR_W + 31) / 32; word++) begin
      addr = (addr << 32) | ADDR_W'($urandom());
    end
    return addr;
  endfunction

  function automatic key_t random_key();
    key_t key;
    for (int word = 0; word < (KEY_W + 31) / 32; word++) begin
      key = (key << 32) | KEY_W'($urandom());
    end
    return key;
  endfunction

  // Key that matches a rule, random elsewhere
  function automatic key_t key_for(input acl_rule_t rule);
    key_t key;
    int width;
    key = random_key();
    width = family_width(rule.family);
    key.vrf = rule.vrf;
    key.family = rule.family;
    for (int index = 0; index < int'(rule.src_len) && index < width; index++) begin
      key.src[width-1-index] = rule.src[width-1-index];
    end
    for (int index = 0; index < int'(rule.dst_len) && index < width; index++) begin
      key.dst[width-1-index] = rule.dst[width-1-index];
    end
    key.src_port = KEY_PORT_W'($urandom_range(int'(rule.sport_hi), int'(rule.sport_lo)));
    key.dst_port = KEY_PORT_W'($urandom_range(int'(rule.dport_hi), int'(rule.dport_lo)));
    if (!rule.protocol_any) key.protocol = rule.protocol;
    if (!rule.dscp_any) key.dscp = rule.dscp;
    if (!rule.prio_any) key.prio = rule.prio;
    return key;
  endfunction

  // Rule with every field open, of one tuple's family
  function automatic acl_rule_t open_rule(input acl_tuple_t tuple);
    acl_rule_t rule;
    rule = '0;
    rule.family = tuple.family;
    rule.sport_hi = KEY_PORT_W'(PORT_MAX);
    rule.dport_hi = KEY_PORT_W'(PORT_MAX);
    rule.protocol_any = 1'b1;
    rule.dscp_any = 1'b1;
    rule.prio_any = 1'b1;
    rule.src_len = tuple.src_len;
    rule.dst_len = tuple.dst_len;
    rule.id = RULE_ID_W'(next_id);
    return rule;
  endfunction

  // Random rule that fits a tuple, drawn from a few overlapping flows
  function automatic acl_rule_t random_rule(input acl_tuple_t tuple, input logic [ADDR_W-1:0] src,
                                            input logic [ADDR_W-1:0] dst);
    acl_rule_t rule;
    int width;
    int port;
    rule = open_rule(tuple);
    width = family_width(tuple.family);
    rule.vrf = VRF_W'($urandom_range(1, 0));
    rule.src_len = LEN_W'(int'(tuple.src_len) + $urandom_range(width - int'(tuple.src_len), 0));
    rule.dst_len = LEN_W'(int'(tuple.dst_len) + $urandom_range(width - int'(tuple.dst_len), 0));
    if ($urandom_range(3, 0) == 0) rule.src_len = tuple.src_len;
    rule.src = cut(src, tuple.family, int'(rule.src_len));
    rule.dst = cut(dst, tuple.family, int'(rule.dst_len));
    if (tuple.sport_exact || $urandom_range(2, 0) == 0) begin
      port = $urandom_range(20, 0);
      rule.sport_lo = KEY_PORT_W'(port);
      rule.sport_hi = KEY_PORT_W'(port);
    end else if ($urandom_range(1, 0) == 0) begin
      rule.sport_lo = KEY_PORT_W'($urandom_range(10, 0));
      rule.sport_hi = rule.sport_lo + KEY_PORT_W'($urandom_range(10, 0));
    end
    if (tuple.dport_exact || $urandom_range(2, 0) == 0) begin
      port = $urandom_range(20, 0);
      rule.dport_lo = KEY_PORT_W'(port);
      rule.dport_hi = KEY_PORT_W'(port);
    end else if ($urandom_range(1, 0) == 0) begin
      rule.dport_lo = KEY_PORT_W'($urandom_range(10, 0));
      rule.dport_hi = rule.dport_lo + KEY_PORT_W'($urandom_range(10, 0));
    end
    if (tuple.protocol_exact || $urandom_range(1, 0) == 0) begin
      rule.protocol_any = 1'b0;
      rule.protocol = ($urandom_range(1, 0) != 0) ? 8'd6 : 8'd17;
    end
    if ($urandom_range(2, 0) == 0) begin
      rule.dscp_any = 1'b0;
      rule.dscp = 6'($urandom_range(3, 0));
    end
    if ($urandom_range(2, 0) == 0) begin
      rule.prio_any = 1'b0;
      rule.prio = 3'($urandom_range(3, 0));
    end
    rule.rank = RULE_PRIO_W'($urandom_range(7, 0));
    rule.action = acl_action_e'($urandom_range(3, 0));
    rule.target.ecmp = 1'($urandom_range(1, 0));
    rule.target.index = NH_W'($urandom());
    rule.tclass = 3'($urandom_range(7, 0));
    return rule;
  endfunction

  // Key near the flows: either a rule's key or a small change of it
  function automatic key_t probe_key();
    key_t key;
    int pick;
    int bit_index;
    if (entries.size() == 0) return random_key();
    pick = $urandom_range(entries.size() - 1, 0);
    key = key_for(entries[pick].rule);
    case ($urandom_range(7, 0))
      0: key.src_port = key.src_port + 1'b1;
      1: key.dst_port = key.dst_port - 1'b1;
      2: key.protocol = key.protocol ^ 8'd23;
      3: key.dscp = key.dscp ^ 6'd1;
      4: key.prio = key.prio ^ 3'd1;
      5: begin
        bit_index = family_width(key.family) - 1 - int'($urandom_range(7, 0));
        key.src[bit_index] = !key.src[bit_index];
      end
      default: ;
    endcase
    return key;
  endfunction

  // Table writes, one per cycle through the rule engine port
  task automatic write_bucket(input int table_index, input int way, input int bucket);
    tbl_if.wr_en = 1'b1;
    tbl_if.wr_all = 1'b0;
    tbl_if.wr_table = ACL_TABLE_W'(table_index);
    tbl_if.wr_way = way[0];
    tbl_if.wr_bucket = ACL_BUCKET_AW'(bucket);
    tbl_if.wr_data = shadow[table_index][way][bucket];
    @(negedge clk);
    tbl_if.wr_en = 1'b0;
  endtask

  task automatic write_slot(input entry_t entry);
    acl_slot_t slot;
    slot.state = entry.state;
    slot.gen = entry.gen;
    slot.rule = entry.rule;
    if (entry.in_stash) begin
      tbl_if.stash_wr_en = 1'b1;
      tbl_if.wr_table = ACL_TABLE_W'(entry.table_index);
      tbl_if.stash_wr_index = ACL_STASH_W'(entry.slot);
      tbl_if.stash_wr_data = slot;
      @(negedge clk);
      tbl_if.stash_wr_en = 1'b0;
    end else begin
      shadow[entry.table_index][entry.way][entry.bucket][entry.slot] = slot;
      write_bucket(entry.table_index, entry.way, entry.bucket);
    end
  endtask

  // Read every stash entry of one table through the engine's read port
  // Entries never written hold an unreset rule, so only their state is compared.
  task automatic check_stash_reads(input int table_index);
    acl_slot_t want;
    int mismatches = 0;
    repeat (ACL_WR_LAT) @(negedge clk);
    for (int entry = 0; entry < ACL_STASH; entry++) begin
      tbl_if.stash_rd_en = 1'b1;
      tbl_if.stash_rd_table = ACL_TABLE_W'(table_index);
      tbl_if.stash_rd_index = ACL_STASH_W'(entry);
      @(negedge clk);
      tbl_if.stash_rd_en = 1'b0;
      tbl_if.stash_rd_index = ~tbl_if.stash_rd_index;
      repeat (ACL_CTL_RD_LAT + 1) @(negedge clk);
      want = stash_flops[table_index][entry];
      if (want.state == SLOT_FREE ? tbl_if.stash_rd_data.state !== SLOT_FREE
                                  : tbl_if.stash_rd_data !== want) begin
        $display("FAIL stash read of table %0d entry %0d: got state %s id %0d, want state %s id %0d",
                 table_index, entry, tbl_if.stash_rd_data.state.name(),
                 tbl_if.stash_rd_data.rule.id, want.state.name(), want.rule.id);
        mismatches++;
      end
    end
    errors += mismatches;
    $display("stash reads of table %0d: %0d entries, %0d mismatches", table_index, ACL_STASH,
             mismatches);
  endtask

  // Read the stash entries of two tables in alternate cycles
  // Each answer is compared in the cycle that the read latency gives it, so a
  // table that keeps its last answer after another table is read fails.
  task automatic check_stash_switch(input int first_table, input int second_table);
    int tables[2];
    int mismatches = 0;
    int reads = 2 * ACL_STASH;
    tables[0] = first_table;
    tables[1] = second_table;
    repeat (ACL_WR_LAT) @(negedge clk);
    for (int step = 0; step < reads + ACL_CTL_RD_LAT; step++) begin
      if (step >= ACL_CTL_RD_LAT) begin
        int answered = step - ACL_CTL_RD_LAT;
        int table_index = tables[answered % 2];
        int entry = answered / 2;
        acl_slot_t want = stash_flops[table_index][entry];
        if (want.state == SLOT_FREE ? tbl_if.stash_rd_data.state !== SLOT_FREE
                                    : tbl_if.stash_rd_data !== want) begin
          $display("FAIL alternate stash read of table %0d entry %0d: got state %s id %0d, want state %s id %0d",
                   table_index, entry, tbl_if.stash_rd_data.state.name(),
                   tbl_if.stash_rd_data.rule.id, want.state.name(), want.rule.id);
          mismatches++;
        end
      end
      tbl_if.stash_rd_en = step < reads;
      tbl_if.stash_rd_table = ACL_TABLE_W'(tables[step % 2]);
      tbl_if.stash_rd_index = ACL_STASH_W'(step / 2);
      @(negedge clk);
    end
    tbl_if.stash_rd_en = 1'b0;
    errors += mismatches;
    $display("alternate stash reads of tables %0d and %0d: %0d reads, %0d mismatches",
             first_table, second_table, reads, mismatches);
  endtask

  function automatic bit slot_taken(input int table_index, input bit in_stash, input int way,
                                    input int bucket, input int slot);
    foreach (entries[index]) begin
      if (entries[index].table_index == table_index && entries[index].in_stash == in_stash &&
          entries[index].slot == slot &&
          (in_stash || (entries[index].way == way && entries[index].bucket == bucket))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Install a rule in its first free bucket slot, or in the stash
  task automatic install(input int table_index, input acl_rule_t rule, input slot_state_e state,
                         input bit gen, input bit stash_only, output bit placed);
    entry_t entry;
    entry.rule = rule;
    entry.state = state;
    entry.gen = gen;
    entry.table_index = table_index;
    placed = 0;
    for (int way = 0; way < WAYS && !placed && !stash_only; way++) begin
      entry.way = way;
      entry.bucket = bucket_of(tuples[table_index], rule, way);
      for (int slot = 0; slot < ACL_SLOTS && !placed; slot++) begin
        if (!slot_taken(table_index, 0, way, entry.bucket, slot)) begin
          entry.in_stash = 0;
          entry.slot = slot;
          placed = 1;
        end
      end
    end
    for (int slot = 0; slot < ACL_STASH && !placed; slot++) begin
      if (!slot_taken(table_index, 1, 0, 0, slot)) begin
        entry.in_stash = 1;
        entry.way = 0;
        entry.bucket = 0;
        entry.slot = slot;
        placed = 1;
      end
    end
    if (placed) begin
      entries.push_back(entry);
      write_slot(entry);
      next_id++;
    end
  endtask

  task automatic set_state(input int index, input slot_state_e state, input bit gen);
    entries[index].state = state;
    entries[index].gen = gen;
    write_slot(entries[index]);
  endtask

  task automatic clear_tables();
    acl_slot_t free_slot;
    free_slot = '0;
    foreach (entries[index]) begin
      entries[index].state = SLOT_FREE;
      write_slot(entries[index]);
    end
    entries.delete();
    next_id = 0;
  endtask

  task automatic set_gen(input bit gen);
    model_gen = gen;
    tbl_if.committed_gen = gen;
    @(negedge clk);
  endtask

  // Wait until every lookup has returned
  task automatic drain();
    repeat (RES_CYCLES + 4) @(negedge clk);
  endtask

  // Drive one key per lane; an idle lane gets a random invalid key
  task automatic drive(input logic [LANES-1:0] valid, input key_t [LANES-1:0] keys);
    key_if.valid = valid;
    key_if.key = keys;
    @(negedge clk);
    key_if.valid = '0;
  endtask

  function automatic bit same_result(input acl_res_t got, input acl_res_t want);
    return (got.hit == want.hit) && (!got.hit || got == want);
  endfunction

  // Land the bucket writes in the tiles and the stash writes in the stash
  // A write presented in cycle c updates either at the end of cycle
  // c + ACL_WR_LAT - 1, so a snapshot taken from then on sees it.
  always @(posedge clk) begin
    while (landing.size() != 0 && landing[0].land <= cycle) begin
      landing_t write;
      write = landing.pop_front();
      if (write.stash) begin
        stash_flops[write.table_index][write.slot] = write.entry;
        continue;
      end
      for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (write.all || (write.table_index == table_index && write.way == way)) begin
            tiles[table_index][way][write.bucket] = write.data;
          end
        end
      end
    end
    if (tbl_if.wr_en === 1'b1) begin
      landing_t write;
      write.land = cycle + longint'(ACL_WR_LAT);
      write.stash = 0;
      write.all = tbl_if.wr_all;
      write.table_index = int'(tbl_if.wr_table);
      write.way = int'(tbl_if.wr_way);
      write.bucket = int'(tbl_if.wr_bucket);
      write.data = tbl_if.wr_data;
      landing.push_back(write);
    end
    if (tbl_if.stash_wr_en === 1'b1) begin
      landing_t write;
      write.land = cycle + longint'(ACL_WR_LAT);
      write.stash = 1;
      write.all = 0;
      write.table_index = int'(tbl_if.wr_table);
      write.slot = int'(tbl_if.stash_wr_index);
      write.entry = tbl_if.stash_wr_data;
      landing.push_back(write);
    end
  end

  // Record each key and check the results and increments
  always @(posedge clk) begin
    if (!rst) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lookup_t lookup;
        count_t  count;

        // Take the snapshot of the key admitted SAMPLE_CYCLES ago
        foreach (pending[lane][index]) begin
          if (!pending[lane][index].sampled &&
              pending[lane][index].cycle + longint'(SAMPLE_CYCLES) == cycle) begin
            pending[lane][index].exact = snapshot_search(pending[lane][index].key);
            pending[lane][index].sampled = 1;
          end
        end

        if (key_if.valid[lane]) begin
          lookup.cycle = cycle;
          lookup.key = key_if.key[lane];
          lookup.gen = model_gen;
          lookup.result[0] = search(key_if.key[lane], 1'b0);
          lookup.result[1] = search(key_if.key[lane], 1'b1);
          lookup.either = (flip_cycle >= 0) && (cycle >= flip_cycle - 8) &&
              (cycle <= flip_cycle + 8);
          lookup.exact_only = exact_only;
          lookup.sampled = 0;
          lookup.exact = '0;
          pending[lane].push_back(lookup);
        end

        if (cnt_if.inc_valid[lane]) begin
          count.cycle = cycle;
          count.id = cnt_if.inc_id[lane];
          count.bytes = cnt_if.inc_bytes[lane];
          counts[lane].push_back(count);
        end

        if (pending[lane].size() != 0 && pending[lane][0].cycle + longint'(RES_CYCLES) == cycle) begin
          acl_res_t got;
          bit       good;
          bit       old_seen;
          lookup = pending[lane].pop_front();
          got = res_if.res[lane];
          good = same_result(got, lookup.result[lookup.gen]);
          if (!lookup.sampled || !same_result(got, lookup.exact)) begin
            $display("FAIL lane %0d cycle %0d: key of cycle %0d, result hit %0d rule %0d, snapshot of cycle %0d holds hit %0d rule %0d",
                     lane, cycle, lookup.cycle, got.hit, got.rule_id,
                     lookup.cycle + longint'(SAMPLE_CYCLES), lookup.exact.hit,
                     lookup.exact.rule_id);
            errors++;
          end
          exact_checked++;
          if (lookup.exact_only) begin
            good = 1;
          end else if (lookup.either) begin
            // Once a lookup saw the commit, every later one sees it too
            old_seen = same_result(got, lookup.result[!flip_gen]) &&
                !same_result(got, lookup.result[flip_gen]);
            good = same_result(got, lookup.result[0]) || same_result(got, lookup.result[1]);
            if (same_result(got, lookup.result[flip_gen]) &&
                !same_result(got, lookup.result[!flip_gen])) begin
              lane_new_seen[lane] = 1;
            end
            if (old_seen && lane_new_seen[lane]) begin
              $display("FAIL lane %0d cycle %0d: old generation seen after the new one", lane,
                       cycle);
              errors++;
            end
          end
          if (!good) begin
            $display("FAIL lane %0d cycle %0d: key of cycle %0d, result hit %0d rule %0d action %0d, expected hit %0d rule %0d action %0d",
                     lane, cycle, lookup.cycle, got.hit, got.rule_id, got.action,
                     lookup.result[lookup.gen].hit, lookup.result[lookup.gen].rule_id,
                     lookup.result[lookup.gen].action);
            errors++;
          end
          checked++;
          if (got.hit) begin
            if (counts[lane].size() == 0) begin
              $display("FAIL lane %0d cycle %0d: hit of rule %0d not counted", lane, cycle,
                       got.rule_id);
              errors++;
            end else begin
              count = counts[lane].pop_front();
              if (count.id != got.rule_id || count.bytes != lookup.key.pkt_len ||
                  count.cycle <= lookup.cycle) begin
                $display("FAIL lane %0d cycle %0d: increment rule %0d bytes %0d at cycle %0d, expected rule %0d bytes %0d after cycle %0d",
                         lane, cycle, count.id, count.bytes, count.cycle, got.rule_id,
                         lookup.key.pkt_len, lookup.cycle);
                errors++;
              end
            end
          end
        end
      end
    end
  end

  task automatic finish_test(input string name, input int start_errors, input int lookups_before);
    drain();
    if (pending[0].size() != 0 || pending[1].size() != 0 || counts[0].size() != 0 ||
        counts[1].size() != 0) begin
      $display("FAIL %s: %0d lookups without result, %0d increments without hit", name,
               pending[0].size() + pending[1].size(), counts[0].size() + counts[1].size());
      errors++;
      for (int lane = 0; lane < LANES; lane++) begin
        pending[lane].delete();
        counts[lane].delete();
      end
    end
    if (errors == start_errors && checked > lookups_before) begin
      passed++;
      $display("test %s: passed, %0d lookups checked", name, checked - lookups_before);
    end else begin
      failed++;
      $display("test %s: FAILED, %0d errors, %0d lookups checked", name, errors - start_errors,
               checked - lookups_before);
    end
  endtask

  // Drive keys that match a rule, on both lanes
  task automatic probe_rule(input acl_rule_t rule);
    key_t [LANES-1:0] keys;
    keys[0] = key_for(rule);
    keys[1] = key_for(rule);
    drive('1, keys);
  endtask

  task automatic set_tuple(input int table_index, input bit family, input int src_len,
                           input int dst_len, input bit protocol_exact, input bit sport_exact,
                           input bit dport_exact);
    tuples[table_index].family = family;
    tuples[table_index].src_len = LEN_W'(src_len);
    tuples[table_index].dst_len = LEN_W'(dst_len);
    tuples[table_index].protocol_exact = protocol_exact;
    tuples[table_index].sport_exact = sport_exact;
    tuples[table_index].dport_exact = dport_exact;
    tbl_if.tuple[table_index] = tuples[table_index];
    @(negedge clk);
  endtask

  // Tests
  `include "gr_acl_tests.svh"

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    checked = 0;
    cycle = 0;
    next_id = 0;
    model_gen = 0;
    flip_cycle = -1;
    flip_gen = 0;
    lane_new_seen = '{default: 0};
    exact_only = 0;
    exact_checked = 0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
          tiles[table_index][way][bucket] = '0;
        end
      end
    end
    rst = 1'b1;
    key_if.valid = '0;
    key_if.key = '0;
    tbl_if.wr_en = 1'b0;
    tbl_if.wr_all = 1'b0;
    tbl_if.wr_table = '0;
    tbl_if.wr_way = 1'b0;
    tbl_if.wr_bucket = '0;
    tbl_if.wr_data = '0;
    tbl_if.stash_wr_en = 1'b0;
    tbl_if.stash_wr_index = '0;
    tbl_if.stash_wr_data = '0;
    tbl_if.stash_rd_en = 1'b0;
    tbl_if.stash_rd_table = '0;
    tbl_if.stash_rd_index = '0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        stash_flops[table_index][entry] = '0;
      end
    end
    tbl_if.committed_gen = 1'b0;
    tbl_if.tuple = '0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      tuples[table_index] = '0;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    run_tests();
    $display("%0d lookups checked against their snapshot", exact_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "acl unit test failed");
    $finish;
  end

endmodule
