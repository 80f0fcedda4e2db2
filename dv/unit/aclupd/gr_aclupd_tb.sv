// Rule engine testbench

module gr_aclupd_tb;
  import gr_pkg::*;
  import gr_aclupd_tb_pkg::*;

  localparam int unsigned ERROR_PRINTS = 60;
  localparam int unsigned INIT_CYCLES_MAX = 6500;
  localparam int unsigned INSERT_CYCLES_MAX = 1200;
  localparam int unsigned OTHER_CYCLES_MAX = 300;
  localparam int unsigned READY_AFTER_RESET = 4098;

  // Engine cycles from acceptance to the first completion cycle
  // Every control-copy read past the first cycle of read latency adds a
  // cycle: one for an insert into a free slot or a delete, two per move
  // (the search read and the execution read) and two more for the home
  // read and the write of the new rule. A command whose last bucket write
  // comes right before its completion waits for that write to land, which
  // costs a cycle for every cycle of write latency past two.
  localparam int unsigned READ_EXTRA = ACL_CTL_RD_LAT - 1;
  localparam int unsigned LAND_EXTRA = (ACL_WR_LAT > 2) ? ACL_WR_LAT - 2 : 0;
  localparam int unsigned CYCLES_INSERT_FREE = 8 + READ_EXTRA + LAND_EXTRA;
  localparam int unsigned CYCLES_INSERT_BASE = 11 + 2 * READ_EXTRA + LAND_EXTRA;
  localparam int unsigned CYCLES_PER_MOVE = 9 + 2 * READ_EXTRA;
  localparam int unsigned CYCLES_TABLE_FULL_MAX = 392 + (ACL_MAX_MOVES + 1) * READ_EXTRA;
  localparam int unsigned CYCLES_INSERT_REFUSED = 6;
  localparam int unsigned CYCLES_DELETE = 5 + READ_EXTRA + LAND_EXTRA;
  localparam int unsigned CYCLES_DELETE_STASH = CYCLES_DELETE;
  localparam int unsigned CYCLES_NORMALIZE_BASE = 2 + LAND_EXTRA;
  localparam int unsigned CYCLES_PER_ENTRY = 3 + READ_EXTRA;
  localparam int unsigned CYCLES_NOTHING_STAGED = 1;
  localparam int unsigned CYCLES_TUPLE = 2;
  localparam int unsigned NORMALIZE_CYCLES_PER_CHANGE = 4 + READ_EXTRA;
  localparam int unsigned FIRST_COMMAND_DELAY_MAX = 2;
  localparam longint unsigned COMMAND_TIMEOUT = 20_000;
  localparam longint unsigned IDLE_TIMEOUT = 50_000;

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

  // Random source and counters
  gr_aclupd_random random;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned case_passed;
  int unsigned case_failed;
  int unsigned errors_at_case_start;

  // Shadow of the lane copies as a lookup sees them
  acl_bucket_t shadow[ACL_TABLES][WAYS][ACL_BUCKETS];
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash_seen;
  logic gen_seen;
  int unsigned holders[ACL_RULES][$];
  int unsigned staged_slots;

  // Bucket writes on their way to the lane copies
  // A bucket or stash write presented in cycle c lands at the end of cycle
  // c + ACL_WR_LAT - 1, so lookups see it from ACL_WR_LAT cycles on, while
  // the generation is seen in the cycle after its write.
  typedef struct packed {
    logic                     valid;
    logic                     all;
    logic [ACL_TABLE_W-1:0]   table_index;
    logic                     way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    acl_bucket_t              data;
  } landing_t;

  landing_t landing[ACL_WR_LAT];
  landing_t write;
  bit write_seen;
  longint unsigned last_write_cycle;

  // Reference model
  rule_entry_t rules[int unsigned];
  acl_tuple_t tuples[ACL_TABLES];
  int unsigned staged_count;

  // Checking state
  bit checking;
  bit after_init_pending;
  bit idle_check_pending;
  bit full_check_pending;
  int unsigned dirty[$];
  longint unsigned reset_release_cycle;
  longint unsigned init_done_cycle;
  int unsigned reset_request;
  bit in_reset;
  bit ready_seen;

  // Command in flight
  cmd_t queue[$];
  bit flight_valid;
  cmd_t flight;
  outcome_t flight_outcome;
  longint unsigned flight_dispatch;
  bit flight_cpl_seen;
  cpl_t flight_cpl;
  int unsigned flight_changes;
  int unsigned flight_moves;
  bit flight_in_stash;
  longint unsigned flight_latency;
  bit moves_open;
  bit finish_pending;
  cmd_t finish_command;
  error_e finish_code;
  longint unsigned finish_latency;
  bit finish_in_stash;
  int unsigned finish_staged;
  int unsigned last_moves;
  int unsigned timing_errors;
  int unsigned flight_staged;
  bit commit_open;
  logic commit_gen;
  bit normalize_open;
  longint unsigned normalize_start;
  int unsigned normalize_changes;
  int unsigned normalize_stalls;
  int unsigned gap_left;
  int unsigned gap_max;
  int unsigned done_count;
  cpl_t last_cpl;
  longint unsigned last_latency;
  longint unsigned first_accept_delay;
  bit first_accept_watch;
  logic [TAG_W-1:0] next_tag;

  // Completion backpressure
  int unsigned stall_percent;
  int unsigned stall_stretch_max;
  int unsigned ready_hold;

  // Hooks for the directed cases
  bit reset_on_move;
  bit reset_on_move_fired;

  // Statistics
  int unsigned longest_path;
  longint unsigned slowest_insert;
  int unsigned slowest_insert_moves;
  longint unsigned slowest_failed_insert;
  longint unsigned slowest_other[string];
  longint unsigned slowest_normalize;
  int unsigned path_histogram[int unsigned];
  int unsigned outcome_seen[string];
  int unsigned insert_moves_total;
  int unsigned inserts_done;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register block stand-in
  always_ff @(posedge clk) begin
    if (rst) begin
      csr_if.init_done <= 1'b0;
    end else begin
      csr_if.init_done <= csr_if.acl_init_done;
    end
  end

  assign csr_if.hash_seed = '0;
  assign csr_if.hash_rotate = '0;
  assign csr_if.pool_init_done = 1'b1;
  assign csr_if.nhop_init_done = 1'b1;
  assign csr_if.alloc_init_done = 1'b1;
  assign csr_if.cnt_init_done = 1'b1;
  assign csr_if.node_used = '0;
  assign csr_if.run_used = '0;
  assign csr_if.limbo_used = '0;
  assign csr_if.epoch_inflight = '0;

  // Report and stop a hung run
  longint unsigned last_transfer;

  function automatic void watchdog(string reason);
    $display("watchdog at cycle %0d: %s", cycle, reason);
    $display("%0d errors in %0d cycles", errors, cycle);
    $display("%0d passed, %0d failed", case_passed, case_failed + 1);
    $fatal(1, "rule engine test watchdog");
  endfunction

  // Report a failed check
  function automatic void error(string message);
    if (errors < ERROR_PRINTS) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
    errors++;
  endfunction

  // Require every bucket write presented so far to land by the end of a cycle
  function automatic void check_landed(string what, longint unsigned by_cycle);
    if (write_seen && (last_write_cycle + ACL_WR_LAT - 1 > by_cycle)) begin
      error($sformatf("%s in cycle %0d, before the bucket write of cycle %0d lands in cycle %0d",
                      what, by_cycle, last_write_cycle, last_write_cycle + ACL_WR_LAT - 1));
    end
  endfunction

  // Shadow access
  function automatic acl_slot_t slot_at(int unsigned location);
    int unsigned table_index;
    table_index = location_table(location);
    if (is_stash(location)) begin
      return stash_seen[table_index][(location-BUCKET_LOCATIONS)%ACL_STASH];
    end
    return shadow[table_index][location_way(location)][location_bucket(location)][location % ACL_SLOTS];
  endfunction

  function automatic bit is_staged_state(input slot_state_e state);
    return (state == SLOT_INS) || (state == SLOT_DEL);
  endfunction

  // Expected visibility of an identifier in this cycle
  // Between a commit's dispatch and its completion the visible set follows
  // the committed generation, so it is the old or the new set as a whole.
  function automatic bit expect_visible(int unsigned id);
    rule_state_e state;
    if (!rules.exists(id)) begin
      return 1'b0;
    end
    state = rules[id].state;
    if (commit_open && (gen_seen != commit_gen)) begin
      return (state == RULE_LIVE) || (state == RULE_STAGED_INSERT);
    end
    return (state == RULE_LIVE) || (state == RULE_STAGED_DELETE);
  endfunction

  // Check the reachability and contents of one identifier
  function automatic void check_id(int unsigned id);
    int unsigned visible;
    acl_rule_t first;
    acl_slot_t slot;
    bit expected;
    visible = 0;
    first = '0;
    foreach (holders[id][index]) begin
      slot = slot_at(holders[id][index]);
      if (acl_slot_visible(slot, gen_seen)) begin
        if (visible == 0) begin
          first = slot.rule;
        end else if (slot.rule != first) begin
          error($sformatf("rule %0d visible twice with different contents (%s)", id,
                          location_name(holders[id][index])));
        end
        if (rules.exists(id) && (location_table(holders[id][index]) != rules[id].table_index)) begin
          error($sformatf("rule %0d visible in %s, inserted into table %0d", id,
                          location_name(holders[id][index]), rules[id].table_index));
        end
        visible++;
      end
    end
    expected = expect_visible(id);
    if (expected && (visible == 0)) begin
      error($sformatf("rule %0d is unreachable (%0d slots hold it, none visible)", id,
                      holders[id].size()));
    end
    if (!expected && (visible != 0)) begin
      error($sformatf("rule %0d is visible but not committed (state %s)", id,
                      rules.exists(id) ? rules[id].state.name() : "absent"));
    end
    if ((visible != 0) && rules.exists(id) && (first != rules[id].rule)) begin
      error($sformatf("rule %0d visible with contents that differ from the insert", id));
    end
  endfunction

  function automatic void check_all_ids();
    for (int unsigned id = 0; id < ACL_RULES; id++) begin
      if ((holders[id].size() != 0) || rules.exists(id)) begin
        check_id(id);
      end
    end
  endfunction

  // A rule must sit in one of its two buckets or in its table's stash
  function automatic void check_placement(int unsigned location, acl_slot_t slot);
    int unsigned table_index;
    int unsigned way;
    int unsigned expected;
    table_index = location_table(location);
    if (!rule_fits(tbl_if.tuple[table_index], slot.rule)) begin
      error($sformatf("rule %0d in %s does not fit the table's tuple", slot.rule.id,
                      location_name(location)));
    end
    if (!is_stash(location)) begin
      way = location_way(location);
      expected = rule_bucket(tbl_if.tuple[table_index], slot.rule, way);
      if (location_bucket(location) != expected) begin
        error($sformatf("rule %0d in %s, its way %0d bucket is %0d", slot.rule.id,
                        location_name(location), way, expected));
      end
    end
  endfunction

  // Record one slot change seen by the lanes
  function automatic void slot_changed(int unsigned location, acl_slot_t old_slot, acl_slot_t new_slot);
    int found[$];
    if (old_slot.state != SLOT_FREE) begin
      found = holders[old_slot.rule.id].find_first_index(x) with (x == location);
      if (found.size() != 0) begin
        holders[old_slot.rule.id].delete(found[0]);
      end
      dirty.push_back(old_slot.rule.id);
    end
    if (new_slot.state != SLOT_FREE) begin
      holders[new_slot.rule.id].push_back(location);
      dirty.push_back(new_slot.rule.id);
      if (checking) begin
        check_placement(location, new_slot);
      end
    end
    staged_slots = staged_slots - int'(is_staged_state(old_slot.state))
        + int'(is_staged_state(new_slot.state));

    // Count the changes and moves of the command in flight
    if (flight_valid) begin
      flight_changes++;
    end
    if (moves_open && (old_slot.state != SLOT_FREE)
        && ((new_slot.state == SLOT_FREE) || (new_slot.rule.id != old_slot.rule.id))) begin
      flight_moves++;
    end
    if (normalize_open) begin
      normalize_changes++;
    end
  endfunction

  function automatic void write_bucket_slots(int unsigned table_index, int unsigned way,
                                             int unsigned bucket, acl_bucket_t data);
    for (int unsigned slot = 0; slot < ACL_SLOTS; slot++) begin
      if (data[slot] != shadow[table_index][way][bucket][slot]) begin
        slot_changed(bucket_location(table_index, way, bucket, slot),
                     shadow[table_index][way][bucket][slot], data[slot]);
      end
    end
    shadow[table_index][way][bucket] = data;
  endfunction

  // Table full is allowed only with both buckets and the stash taken
  function automatic bit table_full_possible(int unsigned table_index, acl_rule_t rule);
    int unsigned bucket;
    for (int unsigned way = 0; way < WAYS; way++) begin
      bucket = rule_bucket(tuples[table_index], rule, way);
      for (int unsigned slot = 0; slot < ACL_SLOTS; slot++) begin
        if (shadow[table_index][way][bucket][slot].state == SLOT_FREE) begin
          return 1'b0;
        end
      end
    end
    for (int unsigned entry = 0; entry < ACL_STASH; entry++) begin
      if (stash_seen[table_index][entry].state == SLOT_FREE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit table_holds_rule(int unsigned table_index);
    foreach (rules[id]) begin
      if (rules[id].table_index == table_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected completion of a command from the model
  function automatic outcome_t predict(cmd_t command);
    outcome_t outcome;
    acl_rule_t rule;
    int unsigned table_index;
    outcome.codes = '0;
    outcome.no_change = 1'b0;
    rule = command.acl_rule;
    table_index = int'(command.acl_table);
    unique case (command.opcode)
      OP_ACL_INSERT: begin
        if (rule_fields_bad(rule) || !rule_fits(tuples[table_index], rule)) begin
          outcome.codes = code_bit(ERR_BAD_FIELD);
        end else if (rules.exists(rule.id)) begin
          outcome.codes = code_bit(ERR_RULE_EXISTS);
        end else if (staged_count >= ACL_STAGE_DEPTH) begin
          outcome.codes = code_bit(ERR_STAGE_FULL);
        end else if (table_full_possible(table_index, rule)) begin
          outcome.codes = code_bit(ERR_NONE) | code_bit(ERR_TABLE_FULL);
        end else begin
          outcome.codes = code_bit(ERR_NONE);
        end
      end
      OP_ACL_DELETE: begin
        if (!rules.exists(rule.id) || (rules[rule.id].state == RULE_STAGED_DELETE)) begin
          outcome.codes = code_bit(ERR_NOT_FOUND);
        end else if (staged_count >= ACL_STAGE_DEPTH) begin
          outcome.codes = code_bit(ERR_STAGE_FULL);
        end else begin
          outcome.codes = code_bit(ERR_NONE);
        end
      end
      OP_ACL_COMMIT, OP_ACL_DISCARD: begin
        outcome.codes = code_bit(ERR_NONE);
        outcome.no_change = (staged_count == 0);
      end
      OP_ACL_TUPLE: begin
        if (tuple_fields_bad(command.acl_tuple)) begin
          outcome.codes = code_bit(ERR_BAD_FIELD);
        end else if (table_holds_rule(table_index)) begin
          outcome.codes = code_bit(ERR_TABLE_BUSY);
        end else begin
          outcome.codes = code_bit(ERR_NONE);
        end
      end
      default: outcome.codes = code_bit(ERR_UNSUPPORTED);
    endcase
    return outcome;
  endfunction

  // Apply a completed command to the model
  function automatic void apply(cmd_t command, error_e code);
    int unsigned id;
    int unsigned forget[$];
    id = int'(command.acl_rule.id);
    if (code != ERR_NONE) begin
      return;
    end
    unique case (command.opcode)
      OP_ACL_INSERT: begin
        rules[id] = '{RULE_STAGED_INSERT, int'(command.acl_table), stored_rule(command.acl_rule)};
        staged_count++;
      end
      OP_ACL_DELETE: begin
        if (rules.exists(id)) begin
          if (rules[id].state == RULE_STAGED_INSERT) begin
            rules.delete(id);
          end else begin
            rules[id].state = RULE_STAGED_DELETE;
          end
        end
        staged_count++;
      end
      OP_ACL_COMMIT, OP_ACL_DISCARD: begin
        foreach (rules[key]) begin
          if ((rules[key].state == RULE_STAGED_INSERT) && (command.opcode == OP_ACL_COMMIT)) begin
            rules[key].state = RULE_LIVE;
          end else if (rules[key].state == RULE_STAGED_INSERT) begin
            forget.push_back(key);
          end else if ((rules[key].state == RULE_STAGED_DELETE)
                       && (command.opcode == OP_ACL_COMMIT)) begin
            forget.push_back(key);
          end else if (rules[key].state == RULE_STAGED_DELETE) begin
            rules[key].state = RULE_LIVE;
          end
        end
        foreach (forget[index]) begin
          rules.delete(forget[index]);
        end
        staged_count = 0;
      end
      OP_ACL_TUPLE: tuples[command.acl_table] = command.acl_tuple;
      default: ;
    endcase
  endfunction

  // Compare every slot with the model while the engine is idle
  function automatic void check_idle_slots();
    int unsigned staged_rules;
    acl_slot_t slot;
    slot_state_e expected_state;
    staged_rules = 0;
    for (int unsigned id = 0; id < ACL_RULES; id++) begin
      if (!rules.exists(id)) begin
        if (holders[id].size() != 0) begin
          error($sformatf("absent rule %0d still held in %s (%s)", id,
                          location_name(holders[id][0]),
                          state_name(slot_at(holders[id][0]).state)));
        end
        continue;
      end
      if (rules[id].state != RULE_LIVE) begin
        staged_rules++;
      end
      if (holders[id].size() != 1) begin
        error($sformatf("rule %0d held in %0d slots while idle", id, holders[id].size()));
        continue;
      end
      slot = slot_at(holders[id][0]);
      unique case (rules[id].state)
        RULE_LIVE: expected_state = SLOT_LIVE;
        RULE_STAGED_INSERT: expected_state = SLOT_INS;
        default: expected_state = SLOT_DEL;
      endcase
      if (slot.state != expected_state) begin
        error($sformatf("rule %0d in %s is %s, expected %s", id, location_name(holders[id][0]),
                        state_name(slot.state), state_name(expected_state)));
      end
      if (slot.rule != rules[id].rule) begin
        error($sformatf("rule %0d in %s differs from the insert", id,
                        location_name(holders[id][0])));
      end
      if (location_table(holders[id][0]) != rules[id].table_index) begin
        error($sformatf("rule %0d in %s, inserted into table %0d", id,
                        location_name(holders[id][0]), rules[id].table_index));
      end
    end
    if (staged_slots != staged_rules) begin
      error($sformatf("%0d slots in a staged state while idle, %0d rules staged", staged_slots,
                      staged_rules));
    end
  endfunction

  // Compare the registers and tuples with the model
  function automatic void check_registers();
    if (int'(csr_if.acl_staged) != staged_count) begin
      error($sformatf("ACL_STATE staged %0d, expected %0d", csr_if.acl_staged, staged_count));
    end
    if (int'(csr_if.acl_rules) != rules.num()) begin
      error($sformatf("ACL_STATE rules %0d, expected %0d", csr_if.acl_rules, rules.num()));
    end
    if (csr_if.acl_committed_gen != tbl_if.committed_gen) begin
      error("ACL_STATE generation differs from the lanes' generation");
    end
    for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
      if ((tbl_if.tuple[table_index] != tuples[table_index])
          || (csr_if.acl_tuple[table_index] != tuples[table_index])) begin
        error($sformatf("tuple of table %0d is %h (register %h), expected %h", table_index,
                        tbl_if.tuple[table_index], csr_if.acl_tuple[table_index],
                        tuples[table_index]));
      end
    end
  endfunction

  function automatic void check_idle();
    check_idle_slots();
    check_registers();
  endfunction

  // Initialization must leave every slot free and the state cleared
  function automatic void check_after_init();
    int unsigned left;
    left = 0;
    for (int unsigned id = 0; id < ACL_RULES; id++) begin
      left += holders[id].size();
    end
    if (left != 0) begin
      error($sformatf("%0d slots not free after initialization", left));
    end
    if (tbl_if.committed_gen !== 1'b0) begin
      error("committed generation is not 0 after initialization");
    end
    for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
      if (tbl_if.tuple[table_index] !== '0) begin
        error($sformatf("tuple of table %0d is not 0 after initialization", table_index));
      end
    end
    if ((csr_if.acl_staged !== '0) || (csr_if.acl_rules !== '0)) begin
      error("ACL_STATE counts are not 0 after initialization");
    end
  endfunction

  // Report a command time that differs from the specification
  function automatic void time_error(string what, longint unsigned seen, string expected);
    if (timing_errors < 10) begin
      error($sformatf("%s took %0d cycles, specified %s", what, seen, expected));
    end else begin
      errors++;
    end
    timing_errors++;
  endfunction

  // Moves, statistics and command times of the last completed command
  function automatic void finish();
    string name;
    longint unsigned cycles;
    int unsigned moves;
    name = finish_command.opcode.name();
    cycles = finish_latency;
    moves = flight_moves;
    moves_open = 1'b0;
    finish_pending = 1'b0;
    last_moves = moves;
    if (moves > ACL_MAX_MOVES) begin
      error($sformatf("insert made %0d moves", moves));
    end

    // Record the statistics
    if ((finish_command.opcode == OP_ACL_INSERT) && (finish_code == ERR_NONE)) begin
      path_histogram[moves]++;
      insert_moves_total += moves;
      inserts_done++;
      if (moves > longest_path) begin
        longest_path = moves;
      end
      if (cycles > slowest_insert) begin
        slowest_insert = cycles;
        slowest_insert_moves = moves;
      end
    end else if (finish_command.opcode == OP_ACL_INSERT) begin
      if (cycles > slowest_failed_insert) begin
        slowest_failed_insert = cycles;
      end
    end else if (!slowest_other.exists(name) || (cycles > slowest_other[name])) begin
      slowest_other[name] = cycles;
    end

    // Compare with the command time table
    unique case (finish_command.opcode)
      OP_ACL_INSERT: begin
        if ((finish_code == ERR_NONE) && (moves == 0) && (cycles != CYCLES_INSERT_FREE)) begin
          time_error("insert without moves", cycles, $sformatf("%0d", CYCLES_INSERT_FREE));
        end else if ((finish_code == ERR_NONE) && (moves != 0)
                     && (cycles != CYCLES_INSERT_BASE + CYCLES_PER_MOVE * moves)) begin
          time_error($sformatf("insert with %0d moves", moves), cycles,
                     $sformatf("%0d", CYCLES_INSERT_BASE + CYCLES_PER_MOVE * moves));
        end else if ((finish_code == ERR_TABLE_FULL) && (cycles > CYCLES_TABLE_FULL_MAX)) begin
          time_error("insert failing with table full", cycles,
                     $sformatf("at most %0d", CYCLES_TABLE_FULL_MAX));
        end else if (!(finish_code inside {ERR_NONE, ERR_TABLE_FULL})
                     && (cycles != CYCLES_INSERT_REFUSED)) begin
          time_error($sformatf("insert failing with %s", code_name(finish_code)), cycles,
                     $sformatf("%0d", CYCLES_INSERT_REFUSED));
        end
      end
      OP_ACL_DELETE: begin
        if ((finish_code == ERR_NONE)
            && (cycles != (finish_in_stash ? CYCLES_DELETE_STASH : CYCLES_DELETE))) begin
          time_error(finish_in_stash ? "delete of a stash rule" : "delete", cycles,
                     $sformatf("%0d", finish_in_stash ? CYCLES_DELETE_STASH : CYCLES_DELETE));
        end else if (cycles > OTHER_CYCLES_MAX) begin
          time_error("failed delete", cycles, $sformatf("at most %0d", OTHER_CYCLES_MAX));
        end
      end
      OP_ACL_COMMIT, OP_ACL_DISCARD: begin
        if ((finish_staged == 0) && (cycles != CYCLES_NOTHING_STAGED)) begin
          time_error($sformatf("%s with nothing staged", name), cycles,
                     $sformatf("%0d", CYCLES_NOTHING_STAGED));
        end else if (cycles > CYCLES_NORMALIZE_BASE + CYCLES_PER_ENTRY * finish_staged) begin
          time_error($sformatf("%s of %0d entries", name, finish_staged), cycles,
                     $sformatf("at most %0d", CYCLES_NORMALIZE_BASE
                                              + CYCLES_PER_ENTRY * finish_staged));
        end
      end
      OP_ACL_TUPLE: begin
        if (cycles != CYCLES_TUPLE) begin
          time_error("tuple", cycles, $sformatf("%0d", CYCLES_TUPLE));
        end
      end
      default: ;
    endcase
  endfunction

  // Check a completion against the prediction
  function automatic void complete(cpl_t cpl);
    string name;
    longint unsigned latency;
    name = flight.opcode.name();
    latency = cycle - flight_dispatch;
    if (cpl.tag != flight.tag) begin
      error($sformatf("%s completion tag %h, expected %h", name, cpl.tag, flight.tag));
    end
    if (cpl.opcode != flight.opcode) begin
      error($sformatf("%s completion opcode %h", name, cpl.opcode));
    end
    if (!flight_outcome.codes[cpl.code]) begin
      error($sformatf("%s of rule %0d table %0d completed with %s, expected %s", name,
                      flight.acl_rule.id, flight.acl_table, code_name(cpl.code),
                      codes_text(flight_outcome.codes)));
    end
    if (cpl.no_change != flight_outcome.no_change) begin
      error($sformatf("%s no-change bit %0b, expected %0b", name, cpl.no_change,
                      flight_outcome.no_change));
    end
    if ((cpl.level != '0) || (cpl.reserved != '0) || (cpl.data != '0)) begin
      error($sformatf("%s completion has nonzero level, reserved or data bits", name));
    end
    if ((cpl.code != ERR_NONE) && (flight_changes != 0)) begin
      error($sformatf("%s failed with %s but changed %0d slots", name, code_name(cpl.code),
                      flight_changes));
    end
    outcome_seen[$sformatf("%s %s", name, code_name(cpl.code))]++;

    // Check the moves and times once the last write is in the shadow
    finish_pending = 1'b1;
    finish_command = flight;
    finish_code = cpl.code;
    finish_latency = flight_latency;
    finish_in_stash = flight_in_stash;
    finish_staged = flight_staged;

    apply(flight, cpl.code);
    if (flight.opcode inside {OP_ACL_COMMIT, OP_ACL_DISCARD}) begin
      normalize_open = 1'b1;
      normalize_start = flight_dispatch;
      normalize_changes = 0;
      normalize_stalls = 0;
    end
    commit_open = 1'b0;
    full_check_pending = 1'b1;
    flight_valid = 1'b0;
    last_cpl = cpl;
    last_latency = latency;
    gap_left = random.below(gap_max + 1);
    done_count++;
  endfunction

  // Accept a command into the flight record
  function automatic void dispatch();
    if (flight_valid) begin
      error("command accepted while the previous one has not completed");
    end
    check_registers();
    flight = cmd_if.cmd_data;
    flight_outcome = predict(flight);
    flight_valid = 1'b1;
    flight_dispatch = cycle;
    flight_cpl_seen = 1'b0;
    flight_changes = 0;
    flight_moves = 0;
    moves_open = (flight.opcode == OP_ACL_INSERT);
    flight_staged = staged_count;
    flight_in_stash = 1'b0;
    foreach (holders[flight.acl_rule.id][index]) begin
      flight_in_stash |= is_stash(holders[flight.acl_rule.id][index]);
    end
    if (flight.opcode == OP_ACL_COMMIT) begin
      commit_open = 1'b1;
      commit_gen = gen_seen;
    end

    // Normalization ends when the next command is taken
    if (normalize_open) begin
      if (staged_slots != 0) begin
        error($sformatf("%0d slots left in a staged state when the next command was taken",
                        staged_slots));
      end
      if ((cycle - normalize_start - normalize_stalls) > longint'(slowest_normalize)) begin
        slowest_normalize = cycle - normalize_start - normalize_stalls;
      end
      normalize_open = 1'b0;
    end
    if (first_accept_watch) begin
      first_accept_delay = cycle - init_done_cycle;
      first_accept_watch = 1'b0;
      if (first_accept_delay > FIRST_COMMAND_DELAY_MAX) begin
        error($sformatf("first command after initialization taken %0d cycles late",
                        first_accept_delay));
      end
    end
    idle_check_pending = 1'b1;
  endfunction

  // Clear the model and the flight record at reset
  function automatic void reset_model();
    rules.delete();
    foreach (tuples[index]) begin
      tuples[index] = '0;
    end
    staged_count = 0;
    flight_valid = 1'b0;
    moves_open = 1'b0;
    finish_pending = 1'b0;
    commit_open = 1'b0;
    normalize_open = 1'b0;
    checking = 1'b0;
    idle_check_pending = 1'b0;
    full_check_pending = 1'b0;
    dirty.delete();
  endfunction

  // Observe one cycle
  function automatic void observe();
    // Apply the write that lands now
    write = landing[ACL_WR_LAT-1];
    for (int stage = ACL_WR_LAT - 1; stage > 0; stage--) begin
      landing[stage] = landing[stage-1];
    end
    if (write.valid) begin
      if (write.all) begin
        for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
          for (int unsigned way = 0; way < WAYS; way++) begin
            write_bucket_slots(table_index, way, int'(write.bucket), write.data);
          end
        end
      end else begin
        write_bucket_slots(int'(write.table_index), int'(write.way), int'(write.bucket),
                           write.data);
      end
    end

    // Apply the stash and the generation of this cycle
    if (stash != stash_seen) begin
      for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int unsigned entry = 0; entry < ACL_STASH; entry++) begin
          if (stash[table_index][entry] != stash_seen[table_index][entry]) begin
            slot_changed(stash_location(table_index, entry), stash_seen[table_index][entry],
                         stash[table_index][entry]);
            stash_seen[table_index][entry] = stash[table_index][entry];
          end
        end
      end
    end
    if (tbl_if.committed_gen != gen_seen) begin
      if (!rst && !in_reset) begin
        check_landed("generation flip", cycle - 1);
      end
      gen_seen = tbl_if.committed_gen;
      full_check_pending = 1'b1;
    end
    if (finish_pending) begin
      finish();
    end

    // Take this cycle's write
    write.valid = (tbl_if.wr_en === 1'b1);
    write.all = tbl_if.wr_all;
    write.table_index = tbl_if.wr_table;
    write.way = tbl_if.wr_way;
    write.bucket = tbl_if.wr_bucket;
    write.data = tbl_if.wr_data;
    if (write.valid && !write.all && (int'(write.bucket) >= ACL_BUCKETS)) begin
      error($sformatf("bucket write to index %0d", write.bucket));
      write.valid = 1'b0;
    end
    landing[0] = write;
    if (write.valid || (tbl_if.stash_wr_en === 1'b1)) begin
      write_seen = 1'b1;
      last_write_cycle = cycle;
    end

    // Follow reset and initialization
    if (rst) begin
      if (!in_reset) begin
        reset_model();
      end
      in_reset = 1'b1;
      if (cmd_if.cmd_ready === 1'b1) begin
        error("cmd_ready high during reset");
      end
      if (cmd_if.cpl_valid === 1'b1) begin
        error("cpl_valid high during reset");
      end
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      reset_release_cycle = cycle;
      after_init_pending = 1'b0;
      ready_seen = 1'b0;
    end

    // Count from the last cycle of reset to the first ready cycle
    if (!ready_seen && (cmd_if.cmd_ready === 1'b1)) begin
      ready_seen = 1'b1;
      $display("[%0d] cmd_ready rose %0d cycles after reset ended", cycle,
               cycle - reset_release_cycle + 1);
      if ((cycle - reset_release_cycle + 1) != READY_AFTER_RESET) begin
        error($sformatf("cmd_ready rose %0d cycles after reset ended, specified %0d",
                        cycle - reset_release_cycle + 1, READY_AFTER_RESET));
      end
    end
    if (!checking) begin
      if (after_init_pending) begin
        check_after_init();
        check_all_ids();
        checking = 1'b1;
        after_init_pending = 1'b0;
        dirty.delete();
        full_check_pending = 1'b0;
      end else if (csr_if.acl_init_done === 1'b1) begin
        init_done_cycle = cycle;
        after_init_pending = 1'b1;
        first_accept_watch = (cmd_if.cmd_valid === 1'b1);
        if ((cycle - reset_release_cycle) > INIT_CYCLES_MAX) begin
          error($sformatf("initialization took %0d cycles", cycle - reset_release_cycle));
        end
        $display("[%0d] initialization done after %0d cycles", cycle,
                 cycle - reset_release_cycle);
      end else begin
        if (cmd_if.cmd_ready === 1'b1) begin
          error("cmd_ready high before ACL initialization is done");
        end
        if ((cycle - reset_release_cycle) == INIT_CYCLES_MAX + 1) begin
          error("initialization not done within its bound");
        end
      end
    end

    // Check what lookups see
    if (checking) begin
      if (full_check_pending) begin
        check_all_ids();
        full_check_pending = 1'b0;
      end else begin
        foreach (dirty[index]) begin
          check_id(dirty[index]);
        end
      end
      dirty.delete();
      if (idle_check_pending) begin
        check_idle_slots();
        idle_check_pending = 1'b0;
      end
    end else begin
      dirty.delete();
    end

    // Completion side
    if (cmd_if.cpl_valid === 1'b1) begin
      if (!flight_valid) begin
        error("completion without a command in flight");
      end else begin
        if (!flight_cpl_seen) begin
          flight_cpl_seen = 1'b1;
          flight_cpl = cmd_if.cpl_data;
          if (commit_open && (flight_staged != 0) && (gen_seen == commit_gen)) begin
            error("commit completed before the generation switched");
          end
          flight_latency = cycle - flight_dispatch;
          check_landed($sformatf("%s completion", flight.opcode.name()), cycle);
        end else if (cmd_if.cpl_data != flight_cpl) begin
          error("completion changed while it waited for cpl_ready");
        end
        if (cmd_if.cpl_ready) begin
          complete(cmd_if.cpl_data);
        end
      end
    end else if (flight_valid && flight_cpl_seen) begin
      error("completion withdrawn before cpl_ready");
    end
    if (flight_valid && ((cycle - flight_dispatch) == COMMAND_TIMEOUT)) begin
      error($sformatf("%s got no completion in %0d cycles", flight.opcode.name(),
                      COMMAND_TIMEOUT));
      watchdog("a command got no completion");
    end

    // End the run when no command or completion moves for a long time
    if ((cmd_if.cmd_valid && cmd_if.cmd_ready) || (cmd_if.cpl_valid && cmd_if.cpl_ready) || rst) begin
      last_transfer = cycle;
    end else if ((cycle - last_transfer) == IDLE_TIMEOUT) begin
      error($sformatf("no command or completion moved for %0d cycles", IDLE_TIMEOUT));
      watchdog("nothing moved");
    end

    // Normalization time excludes cycles held by completion backpressure
    if (normalize_open) begin
      if (cmd_if.cpl_valid && !cmd_if.cpl_ready) begin
        normalize_stalls++;
      end
      if ((cycle - normalize_start - normalize_stalls)
          > OTHER_CYCLES_MAX + NORMALIZE_CYCLES_PER_CHANGE * ACL_STAGE_DEPTH + 1) begin
        if (staged_slots != 0) begin
          error($sformatf("%0d slots still staged %0d cycles after a commit or discard",
                          staged_slots, cycle - normalize_start));
          normalize_open = 1'b0;
        end
      end
    end

    // Command side
    if ((cmd_if.cmd_valid === 1'b1) && (cmd_if.cmd_ready === 1'b1)) begin
      if (!checking && !after_init_pending) begin
        error("command taken before ACL initialization is done");
      end
      check_landed($sformatf("%s taken", cmd_if.cmd_data.opcode.name()), cycle - 1);
      dispatch();
    end
  endfunction

  // Drive the command, completion and reset inputs
  task automatic drive();
    if (reset_request != 0) begin
      rst <= 1'b1;
      reset_request--;
    end else begin
      rst <= 1'b0;
    end
    if (reset_on_move && !reset_on_move_fired && flight_valid && (flight_moves != 0)) begin
      reset_on_move_fired = 1'b1;
      $display("[%0d] reset in the middle of an insert, %0d moves made", cycle, flight_moves);
      reset_request = 3;
      rst <= 1'b1;
    end

    // Offer the next command once the previous one has completed
    if ((cmd_if.cmd_valid === 1'b1) && (cmd_if.cmd_ready === 1'b1) || rst) begin
      cmd_if.cmd_valid <= 1'b0;
    end
    if ((cmd_if.cmd_valid !== 1'b1) && !flight_valid && (queue.size() != 0)) begin
      if (gap_left != 0) begin
        gap_left--;
      end else begin
        cmd_if.cmd_valid <= 1'b1;
        cmd_if.cmd_data  <= queue.pop_front();
      end
    end

    // Hold cpl_ready in stretches
    if (ready_hold != 0) begin
      ready_hold--;
    end else begin
      cmd_if.cpl_ready <= !random.chance(stall_percent);
      ready_hold = random.below(stall_stretch_max + 1);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    observe();
    drive();
  end

  // Rule construction
  function automatic acl_rule_t random_rule(int unsigned table_index, int unsigned id);
    acl_rule_t rule;
    acl_tuple_t tuple;
    tuple = tuples[table_index];
    rule = '0;
    rule.id = RULE_ID_W'(id);
    rule.vrf = VRF_W'(random.below(4));
    rule.family = tuple.family;
    rule.src_len = LEN_W'(random.range(tuple.src_len, max_length(tuple.family)));
    rule.dst_len = LEN_W'(random.range(tuple.dst_len, max_length(tuple.family)));
    rule.src = random.wide() & prefix_mask(rule.family, rule.src_len);
    rule.dst = random.wide() & prefix_mask(rule.family, rule.dst_len);
    rule.sport_lo = KEY_PORT_W'(random.below(1 << KEY_PORT_W));
    rule.sport_hi = tuple.sport_exact ? rule.sport_lo
        : KEY_PORT_W'(random.range(rule.sport_lo, (1 << KEY_PORT_W) - 1));
    rule.dport_lo = KEY_PORT_W'(random.below(1 << KEY_PORT_W));
    rule.dport_hi = tuple.dport_exact ? rule.dport_lo
        : KEY_PORT_W'(random.range(rule.dport_lo, (1 << KEY_PORT_W) - 1));
    rule.protocol = 8'(random.below(256));
    rule.protocol_any = !tuple.protocol_exact && random.chance(30);
    rule.dscp = 6'(random.below(64));
    rule.dscp_any = random.chance(50);
    rule.prio = 3'(random.below(8));
    rule.prio_any = random.chance(50);
    rule.rank = RULE_PRIO_W'(random.below(1 << RULE_PRIO_W));
    rule.action = acl_action_e'(random.below(4));
    if (rule.action == ACT_REDIRECT) begin
      rule.target.ecmp = random.chance(50);
      rule.target.index = rule.target.ecmp ? NH_W'(random.below(GROUP_LIMIT))
          : NH_W'(random.below(1 << NH_W));
    end
    if (rule.action == ACT_REMARK) begin
      rule.tclass = 3'(random.below(8));
    end
    return rule;
  endfunction

  // A rule that hashes like `base` under its table's tuple
  function automatic acl_rule_t same_key_rule(acl_rule_t base, int unsigned id);
    acl_rule_t rule;
    rule = base;
    rule.id = RULE_ID_W'(id);
    rule.rank = RULE_PRIO_W'(random.below(1 << RULE_PRIO_W));
    rule.dscp = 6'(random.below(64));
    rule.dscp_any = random.chance(50);
    return rule;
  endfunction

  function automatic acl_tuple_t make_tuple(logic family, int unsigned src_len,
                                            int unsigned dst_len, bit protocol_exact,
                                            bit sport_exact, bit dport_exact);
    acl_tuple_t tuple;
    tuple.family = family;
    tuple.src_len = LEN_W'(src_len);
    tuple.dst_len = LEN_W'(dst_len);
    tuple.protocol_exact = protocol_exact;
    tuple.sport_exact = sport_exact;
    tuple.dport_exact = dport_exact;
    return tuple;
  endfunction

  // Command construction
  function automatic cmd_t new_command(opcode_e opcode);
    cmd_t command;
    command = '0;
    command.opcode = opcode;
    command.tag = next_tag;
    next_tag = next_tag + 1'b1;
    return command;
  endfunction

  function automatic cmd_t insert_command(int unsigned table_index, acl_rule_t rule);
    cmd_t command;
    command = new_command(OP_ACL_INSERT);
    command.acl_table = ACL_TABLE_W'(table_index);
    command.acl_rule = rule;
    return command;
  endfunction

  function automatic cmd_t delete_command(int unsigned id);
    cmd_t command;
    command = new_command(OP_ACL_DELETE);
    command.acl_rule.id = RULE_ID_W'(id);
    return command;
  endfunction

  function automatic cmd_t tuple_command(int unsigned table_index, acl_tuple_t tuple);
    cmd_t command;
    command = new_command(OP_ACL_TUPLE);
    command.acl_table = ACL_TABLE_W'(table_index);
    command.acl_tuple = tuple;
    return command;
  endfunction

  // Send one command and wait for its completion
  task automatic run(cmd_t command, output cpl_t cpl);
    int unsigned ticket;
    ticket = done_count + queue.size() + (flight_valid ? 1 : 0) + 1;
    queue.push_back(command);
    while ((done_count < ticket) && !in_reset) begin
      @(posedge clk);
    end
    @(posedge clk);
    cpl = last_cpl;
  endtask

  task automatic send(cmd_t command);
    cpl_t cpl;
    run(command, cpl);
  endtask

  // Send and require one code
  task automatic expect_code(cmd_t command, error_e code, string what);
    cpl_t cpl;
    run(command, cpl);
    if (in_reset) begin
      return;
    end
    if (cpl.code != code) begin
      error($sformatf("%s: completed with %s, expected %s", what, code_name(cpl.code),
                      code_name(code)));
    end
  endtask

  task automatic expect_no_change(cmd_t command, bit no_change, string what);
    cpl_t cpl;
    run(command, cpl);
    if ((cpl.code != ERR_NONE) || (cpl.no_change != no_change)) begin
      error($sformatf("%s: completed with %s and no-change %0b", what, code_name(cpl.code),
                      cpl.no_change));
    end
  endtask

  task automatic commit();
    send(new_command(OP_ACL_COMMIT));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset and wait for the initialization sweep
  task automatic reset_block();
    queue.delete();
    reset_request = 4;
    wait_cycles(2);
    while (in_reset || !checking) begin
      @(posedge clk);
    end
  endtask

  // Case bookkeeping
  task automatic begin_case(string name);
    errors_at_case_start = errors;
    $display("[%0d] case %s started", cycle, name);
  endtask

  task automatic end_case(string name);
    while (flight_valid || (queue.size() != 0)) begin
      @(posedge clk);
    end
    wait_cycles(4);
    if (checking) begin
      check_idle();
    end
    if (errors == errors_at_case_start) begin
      case_passed++;
      $display("[%0d] case %s passed", cycle, name);
    end else begin
      case_failed++;
      $display("[%0d] case %s FAILED with %0d errors", cycle, name, errors - errors_at_case_start);
    end
  endtask

  `include "gr_aclupd_tests.svh"

  // Junk in the lane copies before the first sweep
  task automatic fill_shadow_with_junk();
    acl_slot_t slot;
    for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        for (int unsigned bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
          for (int unsigned slot_index = 0; slot_index < ACL_SLOTS; slot_index++) begin
            slot = '0;
            if (random.chance(10)) begin
              slot.state = SLOT_LIVE;
              slot.rule.id = RULE_ID_W'(random.below(ACL_RULES));
              holders[slot.rule.id].push_back(
                  bucket_location(table_index, way, bucket, slot_index));
            end
            shadow[table_index][way][bucket][slot_index] = slot;
          end
        end
      end
    end
  endtask

  initial begin
    random = new(1);
    cycle = 0;
    last_transfer = 0;
    errors = 0;
    case_passed = 0;
    case_failed = 0;
    staged_slots = 0;
    stash_seen = '0;
    gen_seen = 1'b0;
    foreach (landing[stage]) begin
      landing[stage] = '0;
    end
    write_seen = 1'b0;
    last_write_cycle = 0;
    in_reset = 1'b0;
    ready_seen = 1'b0;
    reset_release_cycle = 0;
    first_accept_watch = 1'b0;
    reset_on_move = 1'b0;
    reset_on_move_fired = 1'b0;
    gap_left = 0;
    gap_max = 3;
    done_count = 0;
    next_tag = 16'h1000;
    stall_percent = 30;
    stall_stretch_max = 24;
    ready_hold = 0;
    longest_path = 0;
    slowest_insert = 0;
    slowest_insert_moves = 0;
    slowest_normalize = 0;
    slowest_failed_insert = 0;
    timing_errors = 0;
    insert_moves_total = 0;
    inserts_done = 0;
    reset_model();
    fill_shadow_with_junk();
    rst = 1'b1;
    reset_request = 4;
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cmd_data = '0;
    cmd_if.cpl_ready = 1'b0;

    run_cases();

    // Summary
    $display("insert paths: longest %0d moves, mean %0.2f over %0d inserts", longest_path,
             (inserts_done == 0) ? 0.0 : real'(insert_moves_total) / real'(inserts_done),
             inserts_done);
    foreach (path_histogram[moves]) begin
      $display("insert paths: %0d moves in %0d inserts", moves, path_histogram[moves]);
    end
    $display("slowest insert: %0d cycles with %0d moves (bound %0d)", slowest_insert,
             slowest_insert_moves, INSERT_CYCLES_MAX);
    $display("command times that differ from the specification: %0d", timing_errors);
    $display("slowest failed insert: %0d cycles (bound %0d)", slowest_failed_insert,
             INSERT_CYCLES_MAX);
    foreach (slowest_other[name]) begin
      $display("slowest %s: %0d cycles (bound %0d)", name, slowest_other[name], OTHER_CYCLES_MAX);
    end
    $display("slowest commit or discard up to the next command: %0d cycles", slowest_normalize);
    foreach (outcome_seen[name]) begin
      $display("completions %s: %0d", name, outcome_seen[name]);
    end
    $display("%0d errors in %0d cycles", errors, cycle);
    $display("%0d passed, %0d failed", case_passed, case_failed);
    if (case_failed != 0) begin
      $fatal(1, "rule engine test failed");
    end
    $finish;
  end

endmodule
