// ACL rule engine smoke testbench

module gr_aclupd_smoke_tb;
  import gr_pkg::*;

  localparam int unsigned INSERT_BOUND = 1200;
  localparam int unsigned OTHER_BOUND = 300;
  localparam int unsigned STAGED_BOUND = 330;
  localparam int unsigned INIT_BOUND = 6500;
  localparam int unsigned TIMEOUT = 20000;
  localparam int unsigned COMMIT_EVERY = 60;
  localparam int unsigned ERROR_PRINTS = 30;
  localparam int unsigned RANDOM_COMMANDS = 3000;

  // Documented command times, with a cycle for every control-copy read past
  // the first cycle of read latency and for every cycle of bucket write
  // latency past the second
  localparam int unsigned READ_EXTRA = ACL_CTL_RD_LAT - 1;
  localparam int unsigned LAND_EXTRA = (ACL_WR_LAT > 2) ? ACL_WR_LAT - 2 : 0;
  localparam int unsigned INSERT_FREE_CYCLES = 8 + READ_EXTRA + LAND_EXTRA;
  localparam int unsigned INSERT_BASE_CYCLES = 11 + 2 * READ_EXTRA + LAND_EXTRA;
  localparam int unsigned MOVE_CYCLES = 9 + 2 * READ_EXTRA;
  localparam int unsigned TABLE_FULL_CYCLES = 392 + (ACL_MAX_MOVES + 1) * READ_EXTRA;
  localparam int unsigned DELETE_CYCLES = 5 + READ_EXTRA + LAND_EXTRA;
  localparam int unsigned COMMIT_CYCLES = 2 + LAND_EXTRA;
  localparam int unsigned ENTRY_CYCLES = 3 + READ_EXTRA;

  typedef enum int {
    M_ABSENT,
    M_LIVE,
    M_INS,
    M_DEL
  } model_state_e;

  logic clk;
  logic rst;

  gr_cmd_if cmd_if ();
  gr_acl_tbl_if tbl_if ();
  gr_csr_if csr_if ();

  gr_aclupd u_dut (
      .clk(clk),
      .rst(rst),
      .cmd(cmd_if.engine),
      .tbl(tbl_if.upd),
      .csr(csr_if.aclupd)
  );

  // Classifier's stash, written and read by the engine
  // The classifier's compares are not used here.
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash;

  /* verilator lint_off UNUSEDSIGNAL */
  gr_acl_pkg::acl_cand_t [ACL_TABLES-1:0][LANES-1:0][gr_acl_pkg::ACL_STASH_KEEP-1:0] stash_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_acl_stash_bank #(
      .RESETS(1)
  ) u_stash_bank (
      .clk          (clk),
      .rst          (rst),
      .wr_en        (tbl_if.stash_wr_en),
      .wr_table     (tbl_if.wr_table),
      .wr_index     (tbl_if.stash_wr_index),
      .wr_data      (tbl_if.stash_wr_data),
      .rd_en        (tbl_if.stash_rd_en),
      .rd_table     (tbl_if.stash_rd_table),
      .rd_index     (tbl_if.stash_rd_index),
      .rd_data      (tbl_if.stash_rd_data),
      .committed_gen(tbl_if.committed_gen),
      .key          ('0),
      .cand         (stash_cand)
  );

  // Read the entries of each table through the hierarchy
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_stash
    assign stash[table_index] = u_stash_bank.g_table[table_index].u_stash.entries;
  end

  // Lane copy and stash as a lookup would see them
  acl_bucket_t                       shadow              [ACL_TABLES] [        2] [ACL_BUCKETS];
  acl_slot_t                         stash_shadow        [ACL_TABLES] [ACL_STASH];
  int                                loc_count           [ ACL_RULES];
  logic            [ACL_BUCKETS-1:0] swept;

  // Reference model
  model_state_e                      model_state         [ ACL_RULES];
  acl_rule_t                         model_rule          [ ACL_RULES];
  int                                model_table         [ ACL_RULES];
  int                                model_fill          [ACL_TABLES];
  acl_tuple_t                        model_tuple         [ACL_TABLES];
  int                                model_staged;
  int                                model_present;
  logic                              model_gen;

  longint unsigned                   cycle;
  int unsigned                       passed;
  int unsigned                       failed;
  int unsigned                       errors_printed;
  logic            [      TAG_W-1:0] next_tag;
  int unsigned                       writes_in_cmd;
  int unsigned                       stash_writes_in_cmd;
  int unsigned                       max_cycles          [string];
  int unsigned                       max_moves;
  int unsigned                       max_moves_cycles;
  int unsigned                       long_paths;
  int unsigned                       stash_ends;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign csr_if.init_done = csr_if.acl_init_done;

  function automatic void fail(input string message);
    failed++;
    if (errors_printed < ERROR_PRINTS) begin
      $display("FAIL cycle %0d: %s", cycle, message);
      errors_printed++;
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      fail(message);
    end
  endfunction

  // Serial CRC-32 over the hash input, most significant bit first
  function automatic logic [31:0] serial_crc(input logic [ACL_HASH_W-1:0] data);
    logic [31:0] crc;
    logic feedback;
    crc = ACL_HASH_SEED;
    for (int bit_index = ACL_HASH_W - 1; bit_index >= 0; bit_index--) begin
      feedback = data[bit_index] ^ crc[31];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C11DB7 : 32'h0);
    end
    return crc;
  endfunction

  function automatic logic [ACL_BUCKET_AW-1:0] rule_bucket(input acl_tuple_t tuple,
                                                           input acl_rule_t rule, input logic way);
    logic [31:0] crc;
    crc = serial_crc(
        acl_hash_input(
            tuple, rule.vrf, rule.src, rule.dst, rule.protocol, rule.sport_lo, rule.dport_lo)
    );
    return acl_bucket(crc, way);
  endfunction

  // Follow every write to the lane copies and the stash
  // A rule that is overwritten must already sit elsewhere, unless its own
  // slot turns free.
  always @(posedge clk) begin
    int unsigned removed  [$];
    acl_bucket_t old_word;
    removed.delete();
    if (!rst && tbl_if.wr_en) begin
      if (tbl_if.wr_all) begin
        swept[tbl_if.wr_bucket] = 1'b1;
        for (int t = 0; t < ACL_TABLES; t++) begin
          for (int w = 0; w < 2; w++) begin
            shadow[t][w][tbl_if.wr_bucket] = tbl_if.wr_data;
          end
        end
      end else begin
        writes_in_cmd++;
        old_word = shadow[tbl_if.wr_table][tbl_if.wr_way][tbl_if.wr_bucket];
        for (int s = 0; s < ACL_SLOTS; s++) begin
          if (old_word[s] != tbl_if.wr_data[s]) begin
            if (old_word[s].state != SLOT_FREE) begin
              loc_count[old_word[s].rule.id]--;
              if (!(tbl_if.wr_data[s].state == SLOT_FREE &&
                    tbl_if.wr_data[s].rule.id == old_word[s].rule.id)) begin
                removed.push_back(32'(old_word[s].rule.id));
              end
            end
            if (tbl_if.wr_data[s].state != SLOT_FREE) begin
              loc_count[tbl_if.wr_data[s].rule.id]++;
            end
          end
        end
        shadow[tbl_if.wr_table][tbl_if.wr_way][tbl_if.wr_bucket] = tbl_if.wr_data;
      end
    end
    if (!rst && tbl_if.stash_wr_en) begin
      stash_write(int'(tbl_if.wr_table), int'(tbl_if.stash_wr_index), tbl_if.stash_wr_data);
    end
    foreach (removed[index]) begin
      if (loc_count[removed[index]] < 1) begin
        fail($sformatf("rule %0d overwritten before its new place was written", removed[index]));
      end
    end
  end

  // Stash writes on their way to the classifier's stash
  // Each write is counted when it is presented, as the bucket writes are,
  // and the stash is compared with it in the cycle after it lands.
  typedef struct {
    longint unsigned land;
    int              table_index;
    int              entry;
    acl_slot_t       data;
  } stash_landing_t;

  stash_landing_t stash_landing[$];

  function automatic void stash_write(input int table_index, input int entry,
                                      input acl_slot_t data);
    if (data != stash_shadow[table_index][entry]) begin
      if (stash_shadow[table_index][entry].state != SLOT_FREE) begin
        loc_count[stash_shadow[table_index][entry].rule.id]--;
      end
      if (data.state != SLOT_FREE) begin
        loc_count[data.rule.id]++;
      end
      stash_shadow[table_index][entry] = data;
      stash_writes_in_cmd++;
    end
    stash_landing.push_back('{cycle + longint'(ACL_WR_LAT), table_index, entry, data});
  endfunction

  // Compare the stash with each write that has landed
  always @(negedge clk) begin
    while (stash_landing.size() != 0 && stash_landing[0].land <= cycle) begin
      stash_landing_t write;
      write = stash_landing.pop_front();
      check(stash[write.table_index][write.entry] == write.data,
            $sformatf("stash entry %0d of table %0d after its write", write.entry,
                      write.table_index));
    end
  end

  // Send one command and wait for its completion
  task automatic run_cmd(input cmd_t command, output cpl_t completion, output int unsigned cycles);
    longint unsigned start;
    command.tag = next_tag;
    next_tag++;
    cmd_if.cmd_valid <= 1'b1;
    cmd_if.cmd_data  <= command;
    @(posedge clk);
    while (!cmd_if.cmd_ready) @(posedge clk);
    start = cycle;
    writes_in_cmd = 0;
    stash_writes_in_cmd = 0;
    cmd_if.cmd_valid <= 1'b0;
    @(posedge clk);
    while (!cmd_if.cpl_valid) begin
      @(posedge clk);
      if (cycle - start > 64'(TIMEOUT)) begin
        fail($sformatf("no completion for opcode %0h", command.opcode));
        $finish;
      end
    end
    completion = cmd_if.cpl_data;
    cycles = int'(cycle - start);
    check(completion.tag == command.tag && completion.opcode == command.opcode,
          "completion tag or opcode");
    check(completion.data == '0 && completion.level == '0 && completion.reserved == '0,
          "completion fields beyond the code");
  endtask

  function automatic void note_cycles(input string name, input int unsigned cycles);
    if (!max_cycles.exists(name) || cycles > max_cycles[name]) begin
      max_cycles[name] = cycles;
    end
  endfunction

  // Model decisions
  function automatic bit model_rule_bad(input acl_rule_t rule, input int table_index);
    acl_tuple_t tuple;
    int max_len;
    tuple   = model_tuple[table_index];
    max_len = rule.family ? ADDR_W : V4_ADDR_W;
    return int'(rule.src_len) > max_len || int'(rule.dst_len) > max_len ||
        rule.sport_lo > rule.sport_hi || rule.dport_lo > rule.dport_hi ||
        (rule.action == ACT_REDIRECT && rule.target.ecmp && int'(rule.target.index) >= GROUPS) ||
        rule.family != tuple.family || rule.src_len < tuple.src_len ||
        rule.dst_len < tuple.dst_len || (tuple.protocol_exact && rule.protocol_any) ||
        (tuple.sport_exact && rule.sport_lo != rule.sport_hi) ||
        (tuple.dport_exact && rule.dport_lo != rule.dport_hi);
  endfunction

  function automatic acl_rule_t masked(input acl_rule_t rule);
    acl_rule_t result;
    result = rule;
    result.src &= prefix_mask(rule.family, rule.src_len);
    result.dst &= prefix_mask(rule.family, rule.dst_len);
    return result;
  endfunction

  function automatic bit stash_full(input int table_index);
    for (int e = 0; e < ACL_STASH; e++) begin
      if (stash_shadow[table_index][e].state == SLOT_FREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Compare one table with the model
  function automatic void check_table(input int table_index);
    int found[int];
    int occupied;
    acl_slot_t slot;
    model_state_e expected;
    string where;
    occupied = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < ACL_BUCKETS; b++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          slot = shadow[table_index][w][b][s];
          if (slot.state == SLOT_FREE) continue;
          occupied++;
          where = $sformatf("table %0d way %0d bucket %0d slot %0d", table_index, w, b, s);
          check_slot(table_index, slot, where, found);
          if (int'(rule_bucket(model_tuple[table_index], slot.rule, w[0])) != b) begin
            fail($sformatf("rule %0d outside its bucket at %s", slot.rule.id, where));
          end
        end
      end
    end
    for (int e = 0; e < ACL_STASH; e++) begin
      slot = stash_shadow[table_index][e];
      if (slot.state == SLOT_FREE) continue;
      occupied++;
      check_slot(table_index, slot, $sformatf("table %0d stash %0d", table_index, e), found);
    end
    check(occupied == model_fill[table_index], $sformatf(
          "table %0d holds %0d slots, model %0d", table_index, occupied, model_fill[table_index]));
    check(found.num() == occupied, $sformatf("table %0d holds a rule twice", table_index));
  endfunction

  function automatic void check_slot(input int table_index, input acl_slot_t slot,
                                     input string where, ref int found[int]);
    model_state_e expected;
    int id;
    id = int'(slot.rule.id);
    expected = model_state[id];
    if (found.exists(id)) begin
      fail($sformatf("rule %0d found twice, again at %s", id, where));
    end
    found[id] = 1;
    if (expected == M_ABSENT || model_table[id] != table_index) begin
      fail($sformatf("rule %0d at %s is not in the model", id, where));
      return;
    end
    if (slot.rule != model_rule[id]) fail($sformatf("rule %0d fields differ at %s", id, where));
    unique case (expected)
      M_LIVE: if (slot.state != SLOT_LIVE) fail($sformatf("rule %0d not live at %s", id, where));
      M_INS: begin
        if (slot.state != SLOT_INS) fail($sformatf("rule %0d not staged at %s", id, where));
        if (acl_slot_visible(slot, tbl_if.committed_gen)) fail($sformatf("rule %0d visible", id));
      end
      M_DEL: begin
        if (slot.state != SLOT_DEL) fail($sformatf("rule %0d not deleted at %s", id, where));
        if (!acl_slot_visible(slot, tbl_if.committed_gen)) fail($sformatf("rule %0d hidden", id));
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void check_registers();
    check(int'(csr_if.acl_staged) == model_staged, $sformatf(
          "staged count %0d, model %0d", csr_if.acl_staged, model_staged));
    check(int'(csr_if.acl_rules) == model_present, $sformatf(
          "rule count %0d, model %0d", csr_if.acl_rules, model_present));
    check(tbl_if.committed_gen == model_gen && csr_if.acl_committed_gen == model_gen,
          "committed generation");
    for (int t = 0; t < ACL_TABLES; t++) begin
      check(tbl_if.tuple[t] == model_tuple[t] && csr_if.acl_tuple[t] == model_tuple[t], $sformatf(
            "tuple of table %0d", t));
    end
  endfunction

  // Commands wait in a queue for the one driver process
  cmd_t   pending     [$];
  bit     driver_busy;
  error_e last_code;

  function automatic void push_tuple(input int table_index, input acl_tuple_t tuple);
    cmd_t command;
    command = '0;
    command.opcode = OP_ACL_TUPLE;
    command.acl_table = ACL_TABLE_W'(table_index);
    command.acl_tuple = tuple;
    pending.push_back(command);
  endfunction

  function automatic void push_insert(input int table_index, input acl_rule_t rule);
    cmd_t command;
    command = '0;
    command.opcode = OP_ACL_INSERT;
    command.acl_table = ACL_TABLE_W'(table_index);
    command.acl_rule = rule;
    pending.push_back(command);
  endfunction

  function automatic void push_delete(input int id);
    cmd_t command;
    command = '0;
    command.opcode = OP_ACL_DELETE;
    command.acl_rule.id = RULE_ID_W'(id);
    pending.push_back(command);
  endfunction

  function automatic void push_finish(input bit commit);
    cmd_t command;
    command = '0;
    command.opcode = commit ? OP_ACL_COMMIT : OP_ACL_DISCARD;
    pending.push_back(command);
  endfunction

  task automatic settle();
    wait (pending.size() == 0 && !driver_busy);
  endtask

  // Expected outcome of a command under the model
  function automatic error_e expected_code(input cmd_t command);
    int id;
    int max_len;
    id = int'(command.acl_rule.id);
    unique case (command.opcode)
      OP_ACL_TUPLE: begin
        max_len = command.acl_tuple.family ? ADDR_W : V4_ADDR_W;
        if (int'(command.acl_tuple.src_len) > max_len ||
            int'(command.acl_tuple.dst_len) > max_len) begin
          return ERR_BAD_FIELD;
        end
        if (model_fill[command.acl_table] != 0) return ERR_TABLE_BUSY;
        return ERR_NONE;
      end
      OP_ACL_INSERT: begin
        if (model_rule_bad(command.acl_rule, int'(command.acl_table))) return ERR_BAD_FIELD;
        if (model_state[id] != M_ABSENT) return ERR_RULE_EXISTS;
        if (model_staged == ACL_STAGE_DEPTH) return ERR_STAGE_FULL;
        return ERR_NONE;
      end
      OP_ACL_DELETE: begin
        if (model_state[id] == M_ABSENT || model_state[id] == M_DEL) return ERR_NOT_FOUND;
        if (model_staged == ACL_STAGE_DEPTH) return ERR_STAGE_FULL;
        return ERR_NONE;
      end
      default: return ERR_NONE;
    endcase
  endfunction

  // Apply a successful command to the model
  function automatic void model_apply(input cmd_t command);
    int id;
    bit commit;
    id = int'(command.acl_rule.id);
    commit = command.opcode == OP_ACL_COMMIT;
    unique case (command.opcode)
      OP_ACL_TUPLE: model_tuple[command.acl_table] = command.acl_tuple;
      OP_ACL_INSERT: begin
        model_state[id] = M_INS;
        model_rule[id]  = masked(command.acl_rule);
        model_table[id] = int'(command.acl_table);
        model_fill[command.acl_table]++;
        model_staged++;
        model_present++;
      end
      OP_ACL_DELETE: begin
        model_staged++;
        if (model_state[id] == M_INS) begin
          model_state[id] = M_ABSENT;
          model_fill[model_table[id]]--;
          model_present--;
        end else begin
          model_state[id] = M_DEL;
        end
      end
      default: begin
        if (model_staged != 0) begin
          if (commit) model_gen = ~model_gen;
          for (int rule_id = 0; rule_id < ACL_RULES; rule_id++) begin
            if (model_state[rule_id] == M_INS && !commit ||
                model_state[rule_id] == M_DEL && commit) begin
              model_state[rule_id] = M_ABSENT;
              model_fill[model_table[rule_id]]--;
              model_present--;
            end else if (model_state[rule_id] != M_ABSENT) begin
              model_state[rule_id] = M_LIVE;
            end
          end
          model_staged = 0;
        end
      end
    endcase
  endfunction

  // Run each queued command and check it against the model
  initial begin
    cmd_t command;
    cpl_t completion;
    int unsigned cycles;
    int unsigned moves;
    int unsigned bound;
    error_e expected;
    bit table_full;
    int touched;
    string name;
    driver_busy = 1'b0;
    forever begin
      wait (pending.size() != 0);
      driver_busy = 1'b1;
      command = pending.pop_front();
      expected = expected_code(command);
      touched = (command.opcode == OP_ACL_DELETE) ? model_table[command.acl_rule.id] :
          int'(command.acl_table);
      run_cmd(command, completion, cycles);
      last_code = completion.code;
      name = command.opcode.name();
      note_cycles(name, cycles);
      case (command.opcode)
        OP_ACL_INSERT: bound = INSERT_BOUND;
        OP_ACL_COMMIT, OP_ACL_DISCARD: bound = STAGED_BOUND;
        default: bound = OTHER_BOUND;
      endcase
      check(cycles <= bound, $sformatf("%s took %0d cycles", name, cycles));

      // Table full is legal only with a full stash and changes nothing
      table_full = command.opcode == OP_ACL_INSERT && expected == ERR_NONE &&
          completion.code == ERR_TABLE_FULL;
      if (table_full) begin
        check(stash_full(int'(command.acl_table)), "table full with a free stash entry");
        check(writes_in_cmd == 0 && stash_writes_in_cmd == 0, "table full after a write");
      end else begin
        check(completion.code == expected, $sformatf(
              "%s of rule %0d table %0d: code %0d, expected %0d",
              name,
              command.acl_rule.id,
              command.acl_table,
              completion.code,
              expected
              ));
      end
      if (command.opcode inside {OP_ACL_COMMIT, OP_ACL_DISCARD}) begin
        check(completion.no_change == (model_staged == 0), $sformatf("%s no-change bit", name));
      end else begin
        check(!completion.no_change, $sformatf("%s no-change bit", name));
      end

      // Count the moves of a successful insert
      // Compare with the documented times
      unique case (command.opcode)
        OP_ACL_INSERT: begin
          if (table_full) check(cycles <= TABLE_FULL_CYCLES, "table full time");
          if (completion.code != ERR_NONE && !table_full) check(cycles == 6, "refused insert time");
        end
        OP_ACL_DELETE: check(cycles <= DELETE_CYCLES, "delete time");
        OP_ACL_TUPLE: check(cycles == 2, "tuple time");
        default: check(cycles <= COMMIT_CYCLES + ENTRY_CYCLES * model_staged, "commit or discard time");
      endcase

      if (command.opcode == OP_ACL_INSERT && completion.code == ERR_NONE) begin
        moves = writes_in_cmd + stash_writes_in_cmd - 1;
        if (stash_writes_in_cmd != 0) stash_ends++;
        if (moves > max_moves || (moves == max_moves && cycles > max_moves_cycles)) begin
          max_moves = moves;
          max_moves_cycles = cycles;
        end
        if (moves == ACL_MAX_MOVES) long_paths++;
        check(moves <= ACL_MAX_MOVES, $sformatf("insert made %0d moves", moves));
        check(cycles == ((moves == 0) ? INSERT_FREE_CYCLES :
                         INSERT_BASE_CYCLES + MOVE_CYCLES * moves),
              $sformatf("insert with %0d moves took %0d cycles", moves, cycles));
      end

      if (completion.code == ERR_NONE) model_apply(command);
      if (command.opcode inside {OP_ACL_COMMIT, OP_ACL_DISCARD}) begin
        for (int t = 0; t < ACL_TABLES; t++) begin
          if (model_fill[t] != 0) check_table(t);
        end
      end else if (touched >= 0) begin
        check_table(touched);
      end
      check_registers();
      driver_busy = 1'b0;
    end
  end

  // Rule helpers
  function automatic acl_rule_t random_rule(input int id, input acl_tuple_t tuple);
    acl_rule_t rule;
    rule = '0;
    rule.id = RULE_ID_W'(id);
    rule.vrf = VRF_W'($urandom);
    rule.family = tuple.family;
    rule.src = {$urandom, $urandom, $urandom, $urandom};
    rule.dst = {$urandom, $urandom, $urandom, $urandom};
    rule.src_len = tuple.src_len;
    rule.dst_len = tuple.dst_len;
    rule.sport_lo = KEY_PORT_W'($urandom);
    rule.sport_hi = tuple.sport_exact ? rule.sport_lo : rule.sport_lo + KEY_PORT_W'($urandom % 8);
    if (rule.sport_hi < rule.sport_lo) rule.sport_hi = rule.sport_lo;
    rule.dport_lo = KEY_PORT_W'($urandom);
    rule.dport_hi = rule.dport_lo;
    rule.protocol = 8'($urandom);
    rule.protocol_any = tuple.protocol_exact ? 1'b0 : 1'($urandom);
    rule.dscp = 6'($urandom);
    rule.dscp_any = 1'($urandom);
    rule.prio = 3'($urandom);
    rule.rank = RULE_PRIO_W'($urandom);
    rule.action = acl_action_e'($urandom % 4);
    rule.target.ecmp = 1'b0;
    rule.target.index = NH_W'($urandom);
    rule.tclass = 3'($urandom);
    return rule;
  endfunction

  task automatic clear_table(input int table_index);
    for (int id = 0; id < ACL_RULES; id++) begin
      if (model_state[id] != M_ABSENT && model_table[id] == table_index) begin
        if (model_staged == ACL_STAGE_DEPTH) push_finish(1'b1);
        push_delete(id);
        settle();
      end
    end
    push_finish(1'b1);
    settle();
  endtask

  // Test sequence
  initial begin
    acl_tuple_t tuple;
    acl_rule_t rule;
    int unsigned init_cycles;
    int id;
    bit table_full_seen;

    cycle = 0;
    passed = 0;
    failed = 0;
    errors_printed = 0;
    next_tag = '0;
    max_moves = 0;
    max_moves_cycles = 0;
    long_paths = 0;
    stash_ends = 0;
    swept = '0;
    stash_landing.delete();
    model_staged = 0;
    model_present = 0;
    model_gen = 1'b0;
    for (int index = 0; index < ACL_RULES; index++) begin
      model_state[index] = M_ABSENT;
      model_table[index] = -1;
      loc_count[index]   = 0;
    end
    for (int t = 0; t < ACL_TABLES; t++) begin
      model_fill[t]  = 0;
      model_tuple[t] = '0;
      for (int e = 0; e < ACL_STASH; e++) stash_shadow[t][e] = '0;
    end
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cmd_data  = '0;
    cmd_if.cpl_ready = 1'b1;

    // Reset and initialization
    $display("smoke: reset and initialization sweep");
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    init_cycles = 0;
    while (!csr_if.acl_init_done) begin
      @(posedge clk);
      init_cycles++;
      if (cmd_if.cmd_ready && !csr_if.acl_init_done) fail("command ready during the sweep");
      if (init_cycles > INIT_BOUND) begin
        fail("initialization did not finish");
        $finish;
      end
    end
    check(swept == '1, "sweep missed a bucket");
    check(init_cycles <= INIT_BOUND, "initialization time");
    for (int t = 0; t < ACL_TABLES; t++) begin
      for (int e = 0; e < ACL_STASH; e++) begin
        check(stash[t][e].state == SLOT_FREE, "stash entry not free after reset");
      end
    end
    check_registers();
    $display("smoke: initialization took %0d cycles", init_cycles);

    // Tuples
    $display("smoke: tuple commands");
    tuple = '0;
    tuple.src_len = LEN_W'(V4_ADDR_W + 1);
    push_tuple(0, tuple);
    tuple = '0;
    tuple.family = FAMILY_V6;
    tuple.dst_len = LEN_W'(ADDR_W);
    push_tuple(0, tuple);
    tuple = '0;
    tuple.src_len = 8;
    tuple.dst_len = 16;
    tuple.protocol_exact = 1'b1;
    push_tuple(0, tuple);
    tuple = '0;
    tuple.family = FAMILY_V6;
    tuple.src_len = 32;
    tuple.dst_len = 48;
    tuple.sport_exact = 1'b1;
    tuple.dport_exact = 1'b1;
    push_tuple(1, tuple);
    tuple = '0;
    push_tuple(2, tuple);
    tuple.src_len = 32;
    tuple.dst_len = 32;
    push_tuple(3, tuple);
    settle();

    // Field errors
    $display("smoke: insert field checks");
    rule = random_rule(100, model_tuple[0]);
    rule.family = FAMILY_V6;
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[0]);
    rule.src_len = 4;
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[0]);
    rule.dst_len = 33;
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[0]);
    rule.protocol_any = 1'b1;
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[0]);
    rule.sport_lo = 16'd9;
    rule.sport_hi = 16'd8;
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[0]);
    rule.action = ACT_REDIRECT;
    rule.target.ecmp = 1'b1;
    rule.target.index = NH_W'(GROUPS);
    push_insert(0, rule);
    rule = random_rule(100, model_tuple[1]);
    rule.dport_hi = rule.dport_lo + 1'b1;
    push_insert(1, rule);
    settle();

    // Staging, commit, discard and delete
    $display("smoke: staging, commit, discard and delete");
    push_finish(1'b1);
    push_finish(1'b0);
    for (id = 0; id < 10; id++) push_insert(0, random_rule(id, model_tuple[0]));
    push_insert(1, random_rule(3, model_tuple[1]));
    for (id = 10; id < 20; id++) push_insert(1, random_rule(id, model_tuple[1]));
    push_delete(4);
    push_delete(4);
    push_delete(500);
    push_finish(1'b1);
    push_delete(5);
    push_delete(5);
    push_delete(12);
    push_insert(0, random_rule(5, model_tuple[0]));
    push_insert(0, random_rule(30, model_tuple[0]));
    push_finish(1'b0);
    push_delete(6);
    push_insert(0, random_rule(31, model_tuple[0]));
    push_delete(31);
    push_finish(1'b1);
    push_tuple(0, model_tuple[0]);
    push_delete(31);
    push_insert(0, random_rule(31, model_tuple[0]));
    push_finish(1'b1);
    settle();

    // Stage full
    $display("smoke: stage full");
    for (id = 100; id < 100 + ACL_STAGE_DEPTH + 1; id++) begin
      push_insert(2, random_rule(id, model_tuple[2]));
    end
    push_delete(7);
    push_delete(100);
    push_finish(1'b0);
    push_delete(7);
    push_finish(1'b1);
    settle();

    // Colliding rules fill both buckets, then the stash
    $display("smoke: colliding rules in table 2");
    for (id = 200; id < 200 + 2 * ACL_SLOTS + ACL_STASH + 2; id++) begin
      rule = random_rule(id, model_tuple[2]);
      rule.vrf = '0;
      push_insert(2, rule);
      settle();
      if (id - 200 < 2 * ACL_SLOTS + ACL_STASH) begin
        check(last_code == ERR_NONE, $sformatf("colliding insert %0d failed", id - 200));
      end else begin
        check(last_code == ERR_TABLE_FULL, "colliding insert beyond the stash");
      end
      if (model_staged >= COMMIT_EVERY) push_finish(1'b1);
    end
    push_finish(1'b1);
    push_tuple(2, model_tuple[2]);
    settle();
    clear_table(2);
    push_tuple(2, model_tuple[2]);
    settle();

    // Fill one table until it is full
    $display("smoke: filling table 3");
    table_full_seen = 1'b0;
    for (id = 1000; id < ACL_RULES && !table_full_seen; id++) begin
      push_insert(3, random_rule(id, model_tuple[3]));
      settle();
      if (last_code == ERR_TABLE_FULL) table_full_seen = 1'b1;
      if (model_staged >= COMMIT_EVERY) push_finish((id % 7) != 0);
      if (id % 200 == 0) begin
        $display("smoke: %0d rules in table 3, longest path %0d moves", model_fill[3], max_moves);
      end
    end
    push_finish(1'b1);
    settle();
    check(table_full_seen, "table 3 never reported table full");
    $display("smoke: table 3 full at %0d rules, %0d inserts made %0d moves, %0d ended in the stash",
             model_fill[3], long_paths, ACL_MAX_MOVES, stash_ends);
    push_tuple(3, model_tuple[3]);
    settle();
    clear_table(3);
    push_tuple(3, model_tuple[3]);
    settle();
    for (int t = 0; t < ACL_TABLES; t++) check_table(t);

    // Random changes on two tables with reused identifiers
    $display("smoke: random changes on tables 4 and 5");
    tuple = '0;
    tuple.src_len = 4;
    push_tuple(4, tuple);
    tuple.family = FAMILY_V6;
    tuple.dst_len = 16;
    tuple.dport_exact = 1'b1;
    push_tuple(5, tuple);
    settle();
    for (int step = 0; step < RANDOM_COMMANDS; step++) begin
      int table_index;
      int unsigned choice;
      id = 20000 + int'($urandom % 400);
      table_index = 4 + int'($urandom % 2);
      choice = $urandom % 16;
      unique case (choice)
        0: push_finish(1'b1);
        1: push_finish(1'b0);
        2, 3, 4, 5, 6: push_delete(id);
        default: push_insert(table_index, random_rule(id, model_tuple[table_index]));
      endcase
      settle();
      if (step % 500 == 0) begin
        $display("smoke: random step %0d, %0d rules present, %0d staged", step, model_present,
                 model_staged);
      end
    end
    push_finish(1'b1);
    settle();
    clear_table(4);
    clear_table(5);

    // Results
    foreach (max_cycles[name]) $display("smoke: longest %s %0d cycles", name, max_cycles[name]);
    $display("smoke: longest path %0d moves in %0d cycles", max_moves, max_moves_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smoke: failed");
    $finish;
  end

endmodule
