// Rule engine test cases

  int unsigned fill_rules;
  int unsigned fill_load_at_full;

  // Rules held in a table's stash
  function automatic int unsigned stash_used(int unsigned table_index);
    int unsigned used;
    used = 0;
    for (int unsigned entry = 0; entry < ACL_STASH; entry++) begin
      used += (stash_seen[table_index][entry].state != SLOT_FREE) ? 1 : 0;
    end
    return used;
  endfunction

  function automatic int unsigned rules_in_table(int unsigned table_index);
    int unsigned count;
    count = 0;
    foreach (rules[id]) begin
      count += (rules[id].table_index == table_index) ? 1 : 0;
    end
    return count;
  endfunction

  // First command while the sweep runs
  task automatic case_init();
    begin_case("init");
    queue.push_back(tuple_command(5, make_tuple(FAMILY_V6, 64, 64, 1'b1, 1'b0, 1'b1)));
    while (!checking || flight_valid || (queue.size() != 0)) begin
      @(posedge clk);
    end
    $display("[%0d] first command taken %0d cycles after initialization", cycle,
             first_accept_delay);
    send(tuple_command(5, '0));
    end_case("init");
  endtask

  // Rules with distinct keys go straight into their buckets
  task automatic case_insert_empty();
    acl_rule_t rule;
    cpl_t cpl;
    begin_case("insert_empty");
    expect_code(tuple_command(0, make_tuple(FAMILY_V4, 16, 16, 1'b1, 1'b0, 1'b0)), ERR_NONE,
                "tuple of table 0");
    for (int unsigned id = 100; id < 116; id++) begin
      rule = random_rule(0, id);
      run(insert_command(0, rule), cpl);
      if (cpl.code != ERR_NONE) begin
        error($sformatf("insert of rule %0d into an empty table: %s", id, code_name(cpl.code)));
      end
      if (last_moves != 0) begin
        error($sformatf("insert of rule %0d into an empty table made %0d moves", id, last_moves));
      end
    end
    commit();
    for (int unsigned id = 100; id < 116; id += 2) begin
      expect_code(delete_command(id), ERR_NONE, "delete of a live rule");
    end
    commit();
    end_case("insert_empty");
  endtask

  // Error codes and the no-change bit
  task automatic case_error_codes();
    acl_rule_t rule;
    acl_rule_t other;
    begin_case("errors");
    expect_code(tuple_command(1, make_tuple(FAMILY_V6, 48, 32, 1'b0, 1'b1, 1'b0)), ERR_NONE,
                "tuple of table 1");
    expect_code(tuple_command(2, make_tuple(FAMILY_V4, 24, 8, 1'b1, 1'b0, 1'b1)), ERR_NONE,
                "tuple of table 2");
    expect_no_change(new_command(OP_ACL_COMMIT), 1'b1, "commit with nothing staged");
    expect_no_change(new_command(OP_ACL_DISCARD), 1'b1, "discard with nothing staged");

    // Rule exists in every state
    rule = random_rule(1, 200);
    expect_code(insert_command(1, rule), ERR_NONE, "insert of rule 200");
    expect_code(insert_command(1, rule), ERR_RULE_EXISTS, "insert of a staged insert");
    other = random_rule(2, 200);
    expect_code(insert_command(2, other), ERR_RULE_EXISTS, "insert of a staged id elsewhere");
    expect_no_change(new_command(OP_ACL_COMMIT), 1'b0, "commit of one insert");
    expect_code(insert_command(1, rule), ERR_RULE_EXISTS, "insert of a live rule");
    expect_code(delete_command(200), ERR_NONE, "delete of a live rule");
    expect_code(insert_command(1, rule), ERR_RULE_EXISTS, "insert of a staged delete");
    expect_code(delete_command(200), ERR_NOT_FOUND, "second delete of a staged delete");
    expect_code(delete_command(201), ERR_NOT_FOUND, "delete of an absent rule");
    expect_no_change(new_command(OP_ACL_COMMIT), 1'b0, "commit of one delete");
    expect_code(delete_command(200), ERR_NOT_FOUND, "delete of a deleted rule");

    // Delete of a staged insert
    expect_code(insert_command(1, random_rule(1, 202)), ERR_NONE, "insert of rule 202");
    expect_code(delete_command(202), ERR_NONE, "delete of a staged insert");
    expect_code(delete_command(202), ERR_NOT_FOUND, "delete after the staged insert was removed");
    expect_no_change(new_command(OP_ACL_COMMIT), 1'b0, "commit of an insert and its delete");
    expect_code(insert_command(1, random_rule(1, 202)), ERR_NONE, "insert of rule 202 again");
    expect_code(delete_command(202), ERR_NONE, "delete of the staged insert again");
    expect_no_change(new_command(OP_ACL_DISCARD), 1'b0, "discard of an insert and its delete");
    expect_code(delete_command(202), ERR_NOT_FOUND, "delete after the discard");

    // Bad fields
    rule = random_rule(2, 210);
    rule.src_len = 33;
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "IPv4 source length 33");
    rule = random_rule(1, 211);
    rule.dst_len = 129;
    expect_code(insert_command(1, rule), ERR_BAD_FIELD, "IPv6 destination length 129");
    rule = random_rule(1, 212);
    rule.dport_lo = 16'd9;
    rule.dport_hi = 16'd8;
    expect_code(insert_command(1, rule), ERR_BAD_FIELD, "destination port low above high");
    rule = random_rule(2, 213);
    rule.sport_lo = 16'd100;
    rule.sport_hi = 16'd99;
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "source port low above high");
    rule = random_rule(1, 214);
    rule.action = ACT_REDIRECT;
    rule.target.ecmp = 1'b1;
    rule.target.index = NH_W'(GROUP_LIMIT);
    expect_code(insert_command(1, rule), ERR_BAD_FIELD, "redirect to group 4096");
    rule.target.index = NH_W'(GROUP_LIMIT - 1);
    expect_code(insert_command(1, rule), ERR_NONE, "redirect to group 4095");
    rule = random_rule(1, 215);
    rule.action = ACT_REDIRECT;
    rule.target.ecmp = 1'b0;
    rule.target.index = '1;
    expect_code(insert_command(1, rule), ERR_NONE, "redirect to next hop 65535");
    rule = random_rule(2, 216);
    rule.family = FAMILY_V6;
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "family other than the tuple's");
    rule = random_rule(2, 217);
    rule.src_len = 23;
    rule.src = rule.src & prefix_mask(rule.family, rule.src_len);
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "source shorter than the tuple's");
    rule = random_rule(2, 218);
    rule.protocol_any = 1'b1;
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "protocol any on an exact tuple");
    rule = random_rule(2, 219);
    rule.dport_lo = 16'd10;
    rule.dport_hi = 16'd11;
    expect_code(insert_command(2, rule), ERR_BAD_FIELD, "port range on an exact tuple");
    rule = random_rule(2, 220);
    rule.src_len = 32;
    rule.dst_len = 32;
    rule.sport_lo = 16'd0;
    rule.sport_hi = 16'hFFFF;
    expect_code(insert_command(2, rule), ERR_NONE, "longest lengths and full port range");
    expect_code(tuple_command(3, make_tuple(FAMILY_V4, 33, 0, 1'b0, 1'b0, 1'b0)), ERR_BAD_FIELD,
                "tuple IPv4 length 33");
    expect_code(tuple_command(3, make_tuple(FAMILY_V6, 0, 129, 1'b0, 1'b0, 1'b0)), ERR_BAD_FIELD,
                "tuple IPv6 length 129");
    expect_code(tuple_command(3, make_tuple(FAMILY_V6, 128, 128, 1'b1, 1'b1, 1'b1)), ERR_NONE,
                "tuple IPv6 length 128");
    commit();
    end_case("errors");
  endtask

  // Prefix bits beyond the lengths are dropped
  task automatic case_prefix_bits();
    acl_rule_t rule;
    cmd_t command;
    begin_case("prefix_bits");
    rule = random_rule(1, 230);
    command = insert_command(1, rule);
    command.acl_rule.src = rule.src | ~prefix_mask(rule.family, rule.src_len);
    command.acl_rule.dst = rule.dst | ~prefix_mask(rule.family, rule.dst_len);
    expect_code(command, ERR_NONE, "insert with bits beyond the lengths");
    commit();
    end_case("prefix_bits");
  endtask

  // Tuple change only on an empty table
  task automatic case_tuples();
    acl_tuple_t first;
    acl_tuple_t second;
    begin_case("tuples");
    first = make_tuple(FAMILY_V4, 20, 12, 1'b0, 1'b1, 1'b1);
    second = make_tuple(FAMILY_V4, 8, 8, 1'b0, 1'b0, 1'b0);
    expect_code(tuple_command(3, first), ERR_NONE, "tuple of the empty table 3");
    expect_code(tuple_command(3, first), ERR_NONE, "same tuple again");
    expect_code(insert_command(3, random_rule(3, 300)), ERR_NONE, "insert into table 3");
    expect_code(tuple_command(3, second), ERR_TABLE_BUSY, "tuple with a staged insert");
    commit();
    expect_code(tuple_command(3, second), ERR_TABLE_BUSY, "tuple with a live rule");
    expect_code(delete_command(300), ERR_NONE, "delete of the only rule");
    expect_code(tuple_command(3, second), ERR_TABLE_BUSY, "tuple with a staged delete");
    expect_code(tuple_command(4, second), ERR_NONE, "tuple of another table meanwhile");
    commit();
    expect_code(tuple_command(3, second), ERR_NONE, "tuple after the delete is committed");
    expect_code(insert_command(3, random_rule(3, 301)), ERR_NONE, "insert under the new tuple");
    expect_code(tuple_command(3, first), ERR_TABLE_BUSY, "tuple with a staged insert again");
    send(new_command(OP_ACL_DISCARD));
    expect_code(tuple_command(3, first), ERR_NONE, "tuple after the discard");
    expect_code(insert_command(3, random_rule(3, 302)), ERR_NONE, "insert of rule 302");
    expect_code(delete_command(302), ERR_NONE, "delete of the staged insert 302");
    expect_code(tuple_command(3, second), ERR_NONE, "tuple after the staged insert was removed");
    commit();
    end_case("tuples");
  endtask

  // Staging bound of 64 changes
  task automatic case_stage_full();
    acl_rule_t deny;
    cpl_t cpl;
    begin_case("stage_full");
    expect_code(tuple_command(4, make_tuple(FAMILY_V4, 16, 16, 1'b0, 1'b0, 1'b0)), ERR_NONE,
                "tuple of table 4");
    deny = random_rule(4, 400);
    deny.action = ACT_DENY;
    deny.target = '0;
    deny.tclass = '0;
    expect_code(insert_command(4, deny), ERR_NONE, "insert of the deny rule");
    commit();
    expect_code(delete_command(400), ERR_NONE, "delete of the deny rule");
    for (int unsigned id = 401; id < 401 + ACL_STAGE_DEPTH - 2; id++) begin
      expect_code(insert_command(4, random_rule(4, id)), ERR_NONE, "insert while staging");
    end
    expect_code(delete_command(401), ERR_NONE, "delete of a staged insert, 64th change");
    expect_code(insert_command(4, random_rule(4, 470)), ERR_STAGE_FULL, "65th change, insert");
    expect_code(delete_command(402), ERR_STAGE_FULL, "65th change, delete");
    run(delete_command(471), cpl);
    $display("[%0d] delete of an absent rule with the stage full: %s", cycle, code_name(cpl.code));
    expect_no_change(new_command(OP_ACL_DISCARD), 1'b0, "discard of 64 changes");
    expect_code(insert_command(4, random_rule(4, 472)), ERR_NONE, "insert after the discard");
    expect_code(delete_command(400), ERR_NONE, "delete of the deny rule again");
    commit();
    end_case("stage_full");
  endtask

  // The one-bit generation wraps at every second commit
  task automatic case_generation();
    begin_case("generation");
    expect_code(tuple_command(5, make_tuple(FAMILY_V6, 32, 0, 1'b1, 1'b0, 1'b0)), ERR_NONE,
                "tuple of table 5");
    for (int unsigned round = 0; round < 8; round++) begin
      for (int unsigned index = 0; index < 6; index++) begin
        send(insert_command(5, random_rule(5, 500 + round * 6 + index)));
      end
      if (round != 0) begin
        for (int unsigned index = 0; index < 6; index += 2) begin
          send(delete_command(500 + (round - 1) * 6 + index));
        end
      end
      if (round % 3 == 2) begin
        send(new_command(OP_ACL_DISCARD));
      end else begin
        commit();
      end
    end
    end_case("generation");
  endtask

  // Rules with one hashed key fill two buckets and the stash
  task automatic case_per_key_limit();
    acl_rule_t base;
    acl_rule_t rule;
    cpl_t cpl;
    int unsigned moves;
    begin_case("per_key_limit");
    expect_code(tuple_command(6, make_tuple(FAMILY_V4, 8, 8, 1'b0, 1'b0, 1'b0)), ERR_NONE,
                "tuple of table 6");
    base = random_rule(6, 600);
    base.src_len = 8;
    base.dst_len = 8;
    base.src = base.src & prefix_mask(base.family, 8);
    base.dst = base.dst & prefix_mask(base.family, 8);
    moves = 0;
    for (int unsigned index = 0; index < 2 * ACL_SLOTS + ACL_STASH; index++) begin
      rule = same_key_rule(base, 600 + index);
      if (index % 3 == 1) begin
        rule.src_len = 16;
        rule.src[V4_ADDR_W-9-:8] = 8'(index);
      end
      run(insert_command(6, rule), cpl);
      moves += last_moves;
      if (cpl.code != ERR_NONE) begin
        error($sformatf("insert %0d of one key: %s", index + 1, code_name(cpl.code)));
      end
    end
    $display("[%0d] %0d rules of one key staged, %0d in the stash, %0d moves", cycle,
             2 * ACL_SLOTS + ACL_STASH, stash_used(6), moves);
    if (stash_used(6) != ACL_STASH) begin
      error($sformatf("%0d stash entries used, expected %0d", stash_used(6), ACL_STASH));
    end
    expect_code(insert_command(6, same_key_rule(base, 630)), ERR_TABLE_FULL, "25th rule of one key");
    commit();
    expect_code(insert_command(6, same_key_rule(base, 631)), ERR_TABLE_FULL,
                "25th rule after the commit");
    expect_code(delete_command(605), ERR_NONE, "delete of one rule of the key");
    expect_code(insert_command(6, same_key_rule(base, 632)), ERR_TABLE_FULL,
                "insert before the delete is committed");
    commit();
    expect_code(insert_command(6, same_key_rule(base, 633)), ERR_NONE,
                "insert after the delete is committed");
    for (int unsigned id = 600; id < 600 + 2 * ACL_SLOTS + ACL_STASH; id += 3) begin
      if (id != 605) begin
        send(delete_command(id));
      end
    end
    commit();
    for (int unsigned id = 640; id < 648; id++) begin
      send(insert_command(6, same_key_rule(base, id)));
    end
    commit();
    end_case("per_key_limit");
  endtask

  // Fill a table with distinct keys, then up to the first table full
  task automatic case_fill();
    int unsigned target;
    int unsigned next_id;
    int unsigned attempts;
    cpl_t cpl;
    bit full_seen;
    begin_case("fill");
    expect_code(tuple_command(7, make_tuple(FAMILY_V4, 24, 24, 1'b1, 1'b0, 1'b0)), ERR_NONE,
                "tuple of table 7");
    target = (TABLE_SLOTS * 9 + 9) / 10;
    next_id = 10000;
    while (rules_in_table(7) < target) begin
      run(insert_command(7, random_rule(7, next_id)), cpl);
      next_id++;
      if (cpl.code != ERR_NONE) begin
        error($sformatf("insert at load %0d of %0d: %s", rules_in_table(7), TABLE_SLOTS,
                        code_name(cpl.code)));
      end
      if (staged_count >= 60) begin
        commit();
        $display("[%0d] table 7 holds %0d rules, longest path %0d moves, slowest insert %0d cycles",
                 cycle, rules_in_table(7), longest_path, slowest_insert);
      end
    end
    commit();
    fill_rules = rules_in_table(7);
    $display("[%0d] table 7 at %0d of %0d slots, stash %0d, longest path %0d moves, slowest insert %0d cycles",
             cycle, fill_rules, TABLE_SLOTS, stash_used(7), longest_path, slowest_insert);

    // Insert until the first table full
    full_seen = 1'b0;
    attempts = 0;
    while (!full_seen && (attempts < 400)) begin
      run(insert_command(7, random_rule(7, next_id)), cpl);
      next_id++;
      attempts++;
      if (cpl.code == ERR_TABLE_FULL) begin
        full_seen = 1'b1;
      end
      if (staged_count >= 60) begin
        commit();
      end
    end
    commit();
    fill_load_at_full = rules_in_table(7);
    $display("[%0d] first table full at %0d rules of %0d, stash %0d", cycle, fill_load_at_full,
             TABLE_SLOTS, stash_used(7));
    if (!full_seen) begin
      error("table 7 never reported table full");
    end
    end_case("fill");
  endtask

  // Reset while an insert moves rules
  task automatic case_reset_in_move();
    int unsigned next_id;
    int unsigned removed;
    cpl_t cpl;
    begin_case("reset_in_move");

    // Make room for moves again
    removed = 0;
    foreach (rules[id]) begin
      if ((rules[id].table_index == 7) && (removed < 40) && (id % 7 == 0)) begin
        queue.push_back(delete_command(id));
        removed++;
      end
    end
    while (flight_valid || (queue.size() != 0)) begin
      @(posedge clk);
    end
    commit();

    reset_on_move = 1'b1;
    reset_on_move_fired = 1'b0;
    next_id = 20000;
    while (!reset_on_move_fired && (next_id < 20200)) begin
      run(insert_command(7, random_rule(7, next_id)), cpl);
      next_id++;
      if (staged_count >= 60) begin
        commit();
      end
    end
    reset_on_move = 1'b0;
    if (!reset_on_move_fired) begin
      error("no insert with moves found for the reset");
    end

    // The next command waits through the sweep
    while (!in_reset) begin
      @(posedge clk);
    end
    queue.delete();
    queue.push_back(tuple_command(7, make_tuple(FAMILY_V4, 24, 24, 1'b1, 1'b0, 1'b0)));
    while (!checking || flight_valid || (queue.size() != 0)) begin
      @(posedge clk);
    end
    $display("[%0d] first command taken %0d cycles after initialization", cycle,
             first_accept_delay);
    expect_code(insert_command(7, random_rule(7, 10000)), ERR_NONE, "insert after the reset");
    commit();
    end_case("reset_in_move");
  endtask

  // Random mix of every command on a few tables with shared keys
  task automatic case_random(int unsigned seed, int unsigned count);
    string name;
    acl_rule_t bases[int unsigned][$];
    acl_rule_t rule;
    int unsigned table_index;
    int unsigned id;
    int unsigned choice;
    int unsigned ids[$];
    acl_tuple_t new_tuple;
    name = $sformatf("random_seed%0d", seed);
    random = new(seed);
    begin_case(name);
    stall_percent = random.range(10, 70);
    stall_stretch_max = random.range(1, 40);
    gap_max = random.range(0, 4);
    reset_block();
    for (int unsigned index = 0; index < 4; index++) begin
      table_index = 8 + index;
      send(tuple_command(table_index, make_tuple(index[0], random.range(0, 12),
                                                 random.range(0, 12), random.chance(50),
                                                 random.chance(30), random.chance(30))));
      for (int unsigned key = 0; key < 24; key++) begin
        bases[table_index].push_back(random_rule(table_index, 0));
      end
    end
    for (int unsigned step = 0; step < count; step++) begin
      choice = random.below(100);
      table_index = 8 + random.below(4);
      if (choice < 55) begin
        rule = same_key_rule(bases[table_index][random.below(24)], random.below(600));
        if (random.chance(30)) begin
          rule = random_rule(table_index, int'(rule.id));
        end
        if (random.chance(4)) begin
          rule.src_len = LEN_W'(max_length(rule.family) + 1);
        end
        send(insert_command(table_index, rule));
      end else if (choice < 80) begin
        ids.delete();
        foreach (rules[key]) begin
          ids.push_back(key);
        end
        id = ((ids.size() == 0) || random.chance(10)) ? random.below(600)
            : ids[random.below(ids.size())];
        send(delete_command(id));
      end else if (choice < 92) begin
        commit();
      end else if (choice < 96) begin
        send(new_command(OP_ACL_DISCARD));
      end else begin
        new_tuple = make_tuple(table_index[0], random.range(0, 12), random.range(0, 12),
                                  random.chance(50), random.chance(30), random.chance(30));
        send(tuple_command(table_index, new_tuple));
        if (last_cpl.code == ERR_NONE) begin
          bases[table_index].delete();
          for (int unsigned key = 0; key < 24; key++) begin
            bases[table_index].push_back(random_rule(table_index, 0));
          end
        end
      end
      if (step % 500 == 499) begin
        $display("[%0d] %s: %0d commands, %0d rules present", cycle, name, step + 1,
                 rules.num());
      end
    end
    commit();
    end_case(name);
  endtask

  task automatic run_cases();
    case_init();
    case_insert_empty();
    case_error_codes();
    case_prefix_bits();
    case_tuples();
    case_stage_full();
    case_generation();
    case_per_key_limit();
    case_fill();
    case_reset_in_move();
    case_random(1, 2000);
    case_random(2, 2000);
    case_random(3, 2000);
  endtask
