// ACL classifier unit tests

logic [ADDR_W-1:0] flow_src[4];
logic [ADDR_W-1:0] flow_dst[4];

// Write every bucket free, as the initialization sweep does
task automatic sweep();
  for (int bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
    tbl_if.wr_en = 1'b1;
    tbl_if.wr_all = 1'b1;
    tbl_if.wr_bucket = ACL_BUCKET_AW'(bucket);
    tbl_if.wr_data = '0;
    @(negedge clk);
  end
  tbl_if.wr_en = 1'b0;
  tbl_if.wr_all = 1'b0;
  for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
    for (int way = 0; way < WAYS; way++) begin
      for (int bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
        shadow[table_index][way][bucket] = '0;
      end
    end
  end
  @(negedge clk);
endtask

task automatic random_keys(input int cycles);
  key_t [LANES-1:0] keys;
  for (int step = 0; step < cycles; step++) begin
    keys[0] = probe_key();
    keys[1] = probe_key();
    drive('1, keys);
  end
endtask

task automatic must_install(input int table_index, input acl_rule_t rule, input slot_state_e state,
                            input bit gen, input bit stash_only);
  bit placed;
  install(table_index, rule, state, gen, stash_only, placed);
  if (!placed) begin
    $display("FAIL no room for rule %0d in table %0d", rule.id, table_index);
    errors++;
  end
endtask

// Rule of one flow with its own source prefix
function automatic acl_rule_t flow_rule(input int table_index, input int flow, input int rank,
                                        input acl_action_e action);
  acl_rule_t rule;
  rule = open_rule(tuples[table_index]);
  rule.vrf = VRF_W'(1);
  rule.src = cut(flow_src[flow], rule.family, int'(rule.src_len));
  rule.dst = cut(flow_dst[flow], rule.family, int'(rule.dst_len));
  rule.rank = RULE_PRIO_W'(rank);
  rule.action = action;
  rule.target.ecmp = 1'($urandom_range(1, 0));
  rule.target.index = NH_W'($urandom());
  rule.tclass = 3'($urandom_range(7, 0));
  return rule;
endfunction

task automatic test_empty();
  int start_errors = errors;
  int seen = checked;
  $display("test empty: started");
  random_keys(200);
  finish_test("empty", start_errors, seen);
endtask

task automatic test_actions();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rules[4];
  $display("test actions: started");
  set_tuple(0, FAMILY_V4, 8, 8, 0, 0, 0);
  for (int action = 0; action < 4; action++) begin
    rules[action] = flow_rule(0, action, 5, acl_action_e'(action));
    must_install(0, rules[action], SLOT_LIVE, 0, 0);
  end
  for (int round = 0; round < 8; round++) begin
    for (int action = 0; action < 4; action++) probe_rule(rules[action]);
  end
  // An IPv4 key matches whatever its upper address bits hold
  for (int action = 0; action < 4; action++) begin
    key_t [LANES-1:0] keys;
    keys[0] = key_for(rules[action]);
    keys[1] = keys[0];
    keys[0].src[ADDR_W-1:V4_ADDR_W] = '1;
    keys[0].dst[ADDR_W-1:V4_ADDR_W] = '1;
    keys[1].src[ADDR_W-1:V4_ADDR_W] = '0;
    keys[1].dst[ADDR_W-1:V4_ADDR_W] = '0;
    drive('1, keys);
  end
  finish_test("actions", start_errors, seen);
  clear_tables();
endtask

task automatic test_priority();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  int first;
  $display("test priority: started");
  set_tuple(1, FAMILY_V6, 16, 0, 0, 0, 0);
  set_tuple(2, FAMILY_V6, 0, 32, 1, 0, 0);
  set_tuple(3, FAMILY_V6, 48, 48, 0, 0, 0);
  set_tuple(4, FAMILY_V6, 0, 0, 0, 0, 0);
  set_tuple(5, FAMILY_V6, 64, 0, 0, 0, 0);
  first = entries.size();
  for (int table_index = 1; table_index <= 5; table_index++) begin
    rule = flow_rule(table_index, 0, 10 * table_index + $urandom_range(5, 0), ACT_REMARK);
    rule.src_len = LEN_W'(64);
    rule.src = cut(flow_src[0], FAMILY_V6, 64);
    if (table_index == 2) begin
      rule.protocol_any = 1'b0;
      rule.protocol = 8'd6;
    end
    must_install(table_index, rule, SLOT_LIVE, 0, 0);
  end
  // Free the winner table by table, from the highest rank down
  for (int round = 0; round < 5; round++) begin
    for (int step = 0; step < 6; step++) begin
      key_t [LANES-1:0] keys;
      keys[0] = key_for(entries[first].rule);
      keys[1] = key_for(entries[first].rule);
      keys[0].dst = flow_dst[0];
      keys[1].dst = flow_dst[0];
      keys[0].protocol = 8'd6;
      drive('1, keys);
    end
    drain();
    set_state(entries.size() - 1 - round, SLOT_FREE, 0);
  end
  finish_test("priority", start_errors, seen);
  clear_tables();
endtask

task automatic test_tie();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  $display("test tie: started");
  set_tuple(6, FAMILY_V4, 24, 0, 0, 0, 0);
  set_tuple(7, FAMILY_V4, 16, 0, 0, 0, 0);
  next_id = 40;
  rule = flow_rule(6, 1, 9, ACT_DENY);
  must_install(6, rule, SLOT_LIVE, 0, 0);
  next_id = 12;
  rule = flow_rule(7, 1, 9, ACT_PERMIT);
  must_install(7, rule, SLOT_LIVE, 0, 1);
  next_id = 30;
  rule = flow_rule(7, 1, 9, ACT_REDIRECT);
  must_install(7, rule, SLOT_LIVE, 0, 0);
  for (int step = 0; step < 10; step++) probe_rule(entries[0].rule);
  drain();
  // Drop the stash winner, then the bucket winner of table 7
  set_state(1, SLOT_FREE, 0);
  for (int step = 0; step < 10; step++) probe_rule(entries[0].rule);
  drain();
  set_state(2, SLOT_FREE, 0);
  for (int step = 0; step < 10; step++) probe_rule(entries[0].rule);
  finish_test("tie", start_errors, seen);
  clear_tables();
endtask

task automatic test_ports();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  int sports[6] = '{99, 100, 150, 200, 201, 0};
  int dports[4] = '{4, 5, 6, PORT_MAX};
  $display("test ports: started");
  set_tuple(8, FAMILY_V4, 0, 0, 0, 0, 1);
  rule = flow_rule(8, 2, 3, ACT_DENY);
  rule.sport_lo = KEY_PORT_W'(100);
  rule.sport_hi = KEY_PORT_W'(200);
  rule.dport_lo = KEY_PORT_W'(5);
  rule.dport_hi = KEY_PORT_W'(5);
  must_install(8, rule, SLOT_LIVE, 0, 0);
  rule = flow_rule(8, 2, 1, ACT_PERMIT);
  rule.sport_lo = KEY_PORT_W'(PORT_MAX);
  rule.sport_hi = KEY_PORT_W'(PORT_MAX);
  rule.dport_lo = KEY_PORT_W'(PORT_MAX);
  rule.dport_hi = KEY_PORT_W'(PORT_MAX);
  must_install(8, rule, SLOT_LIVE, 0, 0);
  foreach (sports[sport]) begin
    foreach (dports[dport]) begin
      key_t [LANES-1:0] keys;
      keys[0] = key_for(entries[0].rule);
      keys[0].src_port = KEY_PORT_W'(sports[sport]);
      keys[0].dst_port = KEY_PORT_W'(dports[dport]);
      keys[1] = key_for(entries[1].rule);
      keys[1].src_port = KEY_PORT_W'(sport == 5 ? PORT_MAX : sports[sport]);
      keys[1].dst_port = KEY_PORT_W'(dports[dport]);
      drive('1, keys);
    end
  end
  finish_test("ports", start_errors, seen);
  clear_tables();
endtask

task automatic test_wildcards();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  $display("test wildcards: started");
  set_tuple(9, FAMILY_V6, 0, 0, 0, 0, 0);
  set_tuple(10, FAMILY_V6, 0, 0, 1, 0, 0);
  // Any field, then each field exact, with rising ranks
  rule = flow_rule(9, 3, 1, ACT_PERMIT);
  rule.src_len = '0;
  rule.src = '0;
  rule.dst_len = '0;
  rule.dst = '0;
  must_install(9, rule, SLOT_LIVE, 0, 0);
  rule = flow_rule(10, 3, 2, ACT_DENY);
  rule.protocol_any = 1'b0;
  rule.protocol = 8'd17;
  must_install(10, rule, SLOT_LIVE, 0, 0);
  rule = flow_rule(9, 3, 3, ACT_REMARK);
  rule.dscp_any = 1'b0;
  rule.dscp = 6'd46;
  must_install(9, rule, SLOT_LIVE, 0, 0);
  rule = flow_rule(9, 3, 4, ACT_REDIRECT);
  rule.prio_any = 1'b0;
  rule.prio = 3'd5;
  must_install(9, rule, SLOT_LIVE, 0, 0);
  for (int step = 0; step < 64; step++) begin
    key_t [LANES-1:0] keys;
    for (int lane = 0; lane < LANES; lane++) begin
      keys[lane] = key_for(entries[0].rule);
      keys[lane].src[V6_W-1-:8] = 8'($urandom_range(1, 0));
      keys[lane].protocol = ($urandom_range(1, 0) != 0) ? 8'd17 : 8'd6;
      keys[lane].dscp = ($urandom_range(1, 0) != 0) ? 6'd46 : 6'd0;
      keys[lane].prio = ($urandom_range(1, 0) != 0) ? 3'd5 : 3'd4;
    end
    drive('1, keys);
  end
  finish_test("wildcards", start_errors, seen);
  clear_tables();
endtask

// Every slot state under both committed generations
task automatic test_staged();
  int start_errors = errors;
  int seen = checked;
  slot_state_e states[6] = '{SLOT_LIVE, SLOT_INS, SLOT_INS, SLOT_DEL, SLOT_DEL, SLOT_FREE};
  bit gens[6] = '{0, 0, 1, 0, 1, 0};
  acl_rule_t rule;
  $display("test staged: started");
  set_tuple(11, FAMILY_V4, 32, 0, 0, 0, 0);
  set_tuple(12, FAMILY_V4, 0, 0, 0, 0, 0);
  for (int index = 0; index < 6; index++) begin
    for (int place = 0; place < 2; place++) begin
      rule = flow_rule(11 + place, 0, 2, ACT_DENY);
      rule.src_len = LEN_W'(32);
      rule.src = ADDR_W'(32'h0A00_0000 + 32'(index));
      must_install(11 + place, rule, states[index], gens[index], place == 1);
    end
  end
  for (int gen = 0; gen < 2; gen++) begin
    set_gen(gen[0]);
    for (int round = 0; round < 3; round++) begin
      foreach (entries[index]) probe_rule(entries[index].rule);
    end
    drain();
  end
  set_gen(0);
  finish_test("staged", start_errors, seen);
  clear_tables();
endtask

// Fill both buckets of one hash, then the stash
task automatic test_stash();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  $display("test stash: started");
  set_tuple(13, FAMILY_V6, 0, 0, 0, 0, 0);
  for (int index = 0; index < 2 * ACL_SLOTS + ACL_STASH; index++) begin
    rule = flow_rule(13, index % 4, index, ACT_REMARK);
    rule.src_len = LEN_W'(8);
    rule.src = ADDR_W'(index) << (V6_W - 8);
    must_install(13, rule, SLOT_LIVE, 0, 0);
  end
  check_stash_reads(13);
  check_stash_switch(13, 12);
  for (int round = 0; round < 4; round++) begin
    foreach (entries[index]) probe_rule(entries[index].rule);
  end
  // Keys of the lowest and the highest rank
  for (int step = 0; step < 20; step++) begin
    key_t [LANES-1:0] keys;
    keys[0] = key_for(entries[0].rule);
    keys[1] = key_for(entries[$].rule);
    drive('1, keys);
  end
  finish_test("stash", start_errors, seen);
  clear_tables();
endtask

// Change a bucket slot, a stash entry and the generation while keys stream
// Every key is checked against the tables of its own snapshot cycle, so a
// change that lands one cycle apart from the tiles is seen.
task automatic test_snapshot();
  int start_errors = errors;
  int seen = checked;
  acl_rule_t rule;
  int bucket_rule;
  int stash_rule;
  $display("test snapshot: started");
  set_tuple(14, FAMILY_V4, 8, 0, 0, 0, 0);
  rule = flow_rule(14, 0, 1, ACT_PERMIT);
  must_install(14, rule, SLOT_LIVE, 0, 0);
  bucket_rule = entries.size();
  rule = flow_rule(14, 0, 3, ACT_DENY);
  must_install(14, rule, SLOT_LIVE, 0, 0);
  stash_rule = entries.size();
  rule = flow_rule(14, 0, 5, ACT_REMARK);
  must_install(14, rule, SLOT_LIVE, 0, 1);
  rule = flow_rule(14, 0, 7, ACT_REDIRECT);
  must_install(14, rule, SLOT_INS, 1, 0);
  drain();
  exact_only = 1;
  fork
    begin
      for (int step = 0; step < 400; step++) probe_rule(entries[0].rule);
    end
    begin
      for (int change = 0; change < 60; change++) begin
        repeat ($urandom_range(4, 0)) @(negedge clk);
        case ($urandom_range(2, 0))
          0: begin
            set_state(bucket_rule, entries[bucket_rule].state == SLOT_LIVE ? SLOT_FREE : SLOT_LIVE,
                      0);
          end
          1: begin
            set_state(stash_rule, entries[stash_rule].state == SLOT_LIVE ? SLOT_FREE : SLOT_LIVE,
                      0);
          end
          default: set_gen(!model_gen);
        endcase
      end
    end
  join
  exact_only = 0;
  drain();
  set_gen(0);
  finish_test("snapshot", start_errors, seen);
  clear_tables();
endtask

// Random tuples and rules, two keys every cycle
task automatic test_random(input int rules, input int cycles);
  int start_errors = errors;
  int seen = checked;
  int tried;
  bit placed;
  acl_rule_t rule;
  slot_state_e state;
  $display("test random: started");
  for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
    bit family;
    int width;
    family = 1'($urandom_range(1, 0));
    width = family_width(family);
    set_tuple(table_index, family, $urandom_range(3, 0) == 0 ? 0 : $urandom_range(width / 2, 0),
              $urandom_range(width / 4, 0), 1'($urandom_range(3, 0) == 0),
              1'($urandom_range(4, 0) == 0), 1'($urandom_range(4, 0) == 0));
  end
  tried = 0;
  while (entries.size() < rules && tried < 4 * rules) begin
    int table_index;
    table_index = $urandom_range(ACL_TABLES - 1, 0);
    rule = random_rule(tuples[table_index], flow_src[$urandom_range(3, 0)],
                       flow_dst[$urandom_range(3, 0)]);
    case ($urandom_range(7, 0))
      0: state = SLOT_INS;
      1: state = SLOT_DEL;
      default: state = SLOT_LIVE;
    endcase
    install(table_index, rule, state, 1'($urandom_range(1, 0)), $urandom_range(7, 0) == 0,
            placed);
    tried++;
  end
  $display("test random: %0d rules installed", entries.size());
  for (int gen = 0; gen < 2; gen++) begin
    set_gen(gen[0]);
    random_keys(cycles);
    drain();
  end
  set_gen(0);
  finish_test("random", start_errors, seen);
endtask

// Commit while keys stream, on top of the random tables
task automatic test_flip();
  int start_errors = errors;
  int seen = checked;
  $display("test flip: started");
  for (int round = 0; round < 4; round++) begin
    lane_new_seen = '{default: 0};
    fork
      random_keys(60);
      begin
        // Announce the commit cycle before the keys that may see it
        flip_gen = !model_gen;
        flip_cycle = cycle + 30;
        repeat (30) @(negedge clk);
        if (cycle != flip_cycle) begin
          $display("FAIL flip: commit at cycle %0d instead of %0d", cycle, flip_cycle);
          errors++;
        end
        set_gen(flip_gen);
      end
    join
    drain();
    flip_cycle = -1;
  end
  finish_test("flip", start_errors, seen);
  clear_tables();
endtask

task automatic run_tests();
  for (int flow = 0; flow < 4; flow++) begin
    flow_src[flow] = random_addr();
    flow_dst[flow] = random_addr();
  end
  sweep();
  test_empty();
  test_actions();
  test_priority();
  test_tie();
  test_ports();
  test_wildcards();
  test_staged();
  test_stash();
  test_snapshot();
  test_random(600, 1500);
  test_flip();
endtask
