// ACL commit, reset and performance tests

// A staged change of many entries seen all at once, with lookups across the commit
task automatic test_acl_commit();
  logic [9:0] vrf;
  acl_rule_t live[$];
  acl_rule_t old_rules[$];
  acl_rule_t new_rules[$];
  acl_rule_t all[$];
  vrf = 11;
  for (int hop = 1; hop < 4; hop++) void'(write_hop(16'(hop), 64'hE000 + 64'(hop)));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 11, 0, 0), hop_target(1)));
  void'(acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 16)));
  wait_commands();

  // A partial view of a commit gives the live rule, which neither full view gives
  for (int k = 0; k < 16; k++) begin
    acl_rule_t rule;
    live.push_back(make_rule(0, 500 + k, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 11, k, 0),
                             24));
    old_rules.push_back(make_rule(2, 520 + k, 5, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 11, k, 0),
                                  24));
    rule = make_rule(k % 2 ? 2 : 3, 540 + k, 6, ACTION_REDIRECT, vrf, FAMILY_IPV4,
                     ipv4(10, 11, k, 0), 24);
    rule.target = hop_target(2 + k % 2);
    new_rules.push_back(rule);
  end
  all = live;
  foreach (old_rules[k]) all.push_back(old_rules[k]);
  foreach (live[k]) void'(acl_insert(live[k]));
  foreach (old_rules[k]) void'(acl_insert(old_rules[k]));
  void'(acl_commit());
  wait_commands();

  for (int round = 0; round < 8; round++) begin
    step($sformatf("commit %0d of 32 changes with both lanes streaming", round));
    results[0].set_backpressure(round % 2 ? 100 : 80, 0, 0);
    results[1].set_backpressure(round % 2 ? 90 : 100, 0, 0);
    start_acl_feeder(all);
    foreach (old_rules[k]) void'(acl_delete(old_rules[k].id));
    foreach (new_rules[k]) void'(acl_insert(new_rules[k]));
    wait_commands();
    repeat (random.below(200)) @(negedge clk);
    void'(acl_commit());
    wait_commands();
    repeat (300) @(negedge clk);
    stop_feeder();
    wait_keys();
    foreach (new_rules[k])
      expect_rule(acl_key(new_rules[k]), new_rules[k].id,
                  new_rules[k].action == ACTION_DENY ? STATUS_DENY : STATUS_HIT,
                  "new rule after the commit", k % 2);

    // Swap the roles so that the next commit undoes this one
    begin
      acl_rule_t swap[$];
      swap = old_rules;
      old_rules = new_rules;
      new_rules = swap;
    end
  end
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  $display("cover: commit test saw %0d old and %0d new views where they differ",
           model.acl_old_answers, model.acl_new_answers);
endtask

// Discard: staged inserts gone, staged deletes live again
task automatic test_acl_discard();
  logic [9:0] vrf;
  acl_rule_t live[$];
  acl_rule_t staged[$];
  logic [15:0] tag;
  vrf = 12;
  void'(write_hop(1, 64'hF001));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 12, 0, 0), hop_target(1)));
  for (int k = 0; k < 10; k++) begin
    live.push_back(make_rule(0, 600 + k, 5, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 12, k, 0),
                             24));
    staged.push_back(make_rule(1, 610 + k, 9, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 12, k, 0),
                               24));
    void'(acl_insert(live[k]));
  end
  void'(acl_commit());
  wait_commands();

  step("stage five deletes and ten inserts, then discard them under traffic");
  start_acl_feeder(live);
  for (int k = 0; k < 5; k++) void'(acl_delete(600 + k));
  foreach (staged[k]) void'(acl_insert(staged[k]));
  wait_commands();
  check_acl_state(1, 15, 20, "fifteen staged changes");
  tag = acl_discard();
  wait_commands();
  check_no_change(tag, 0, "discard of fifteen changes");
  check_acl_state(1, 0, 10, "after the discard");
  repeat (500) @(negedge clk);
  stop_feeder();
  foreach (live[k]) expect_rule(acl_key(live[k]), 600 + k, STATUS_HIT, "live after the discard");

  step("identifiers after the discard");
  tag = acl_insert(staged[0]);
  wait_commands();
  check_code(tag, CODE_NONE, "insert of a discarded identifier");
  tag = acl_delete(615);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "delete of a discarded insert");
  tag = acl_delete(600);
  wait_commands();
  check_code(tag, CODE_NONE, "delete of a rule whose delete was discarded");
  tag = acl_insert(live[1]);
  wait_commands();
  check_code(tag, CODE_RULE_EXISTS, "insert of a live identifier after the discard");
  void'(acl_discard());
  tag = acl_discard();
  wait_commands();
  check_no_change(tag, 1, "discard with nothing staged");
  check_acl_state(1, 0, 10, "after the second discard");
  expect_rule(acl_key(staged[0]), 600, STATUS_HIT, "insert discarded again");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 1, "commit after the discards");
endtask

// Many commit and discard cycles, with committed rules probed after each
task automatic test_acl_generation();
  logic [9:0] vrf;
  acl_rule_t base[$];
  acl_rule_t cycling[$];
  bit generation;
  int unsigned present;
  vrf = 13;
  void'(write_hop(1, 64'h1301));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 13, 0, 0), hop_target(1)));
  for (int k = 0; k < 5; k++) begin
    base.push_back(make_rule(k % 3, 700 + k, 1, ACTION_REMARK, vrf, FAMILY_IPV4,
                             ipv4(10, 13, k, 0), 24));
    base[k].traffic_class = 3'(k);
    void'(acl_insert(base[k]));
  end
  void'(acl_commit());
  wait_commands();
  generation = 1;
  present = 5;

  for (int round = 0; round < 40; round++) begin
    acl_rule_t rule;
    rule = make_rule(round % 4, 710 + round, 2 + round, ACTION_DENY, vrf, FAMILY_IPV4,
                     ipv4(10, 13, 5 + round % 10, 0), 24);
    cycling.push_back(rule);
    void'(acl_insert(rule));
    present++;
    if (cycling.size() > 3) begin
      void'(acl_delete(cycling[0].id));
      void'(cycling.pop_front());
      present--;
    end
    void'(acl_commit());
    generation = !generation;

    // Stage and drop changes that touch the committed rules
    void'(acl_delete(base[round % 5].id));
    void'(acl_insert(make_rule(3, 790, 60000, ACTION_DENY, vrf, FAMILY_IPV4,
                               ipv4(10, 13, round % 5, 0), 24)));
    void'(acl_discard());
    wait_commands();
    if (round % 8 == 7) step($sformatf("%0d commit and discard cycles", round + 1));
    check_acl_state(generation, 0, present, $sformatf("cycle %0d", round));
    foreach (base[k]) begin
      keys[k%2].queue.push_back(acl_key(base[k]));
      keys[k%2].queue.push_back(acl_key(base[k]));
    end
    foreach (cycling[k]) keys[k%2].queue.push_back(acl_key(cycling[k]));
    for (int k = 0; k < 10; k++)
      keys[k%2].queue.push_back(random_key(vrf, FAMILY_IPV4, ipv4(10, 13, 5 + k, random.below(256)))
      );
    wait_keys();
    expect_rule(acl_key(base[round%5]), base[round%5].id, STATUS_HIT,
                "committed rule after a discard");
    expect_rule(acl_key(cycling[cycling.size()-1]), cycling[cycling.size()-1].id, STATUS_DENY,
                "newest committed rule");
  end
endtask

// Stage limit, rule exists, not found, and delete of a staged insert
task automatic test_acl_stage();
  logic [9:0] vrf;
  logic [15:0] tag;
  acl_rule_t deny_rule;
  acl_rule_t replacement;
  vrf = 14;
  void'(write_hop(1, 64'h1401));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  wait_commands();

  step("64 staged inserts fill the stage");
  for (int k = 0; k < 64; k++)
    void'(acl_insert(make_rule(k % 8, 800 + k, k, ACTION_PERMIT, vrf, FAMILY_IPV4,
                               ipv4(10, 14, k, 0), 24)));
  wait_commands();
  check_acl_state(0, 64, 64, "64 staged inserts");
  tag = acl_insert(make_rule(0, 864, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 14, 64, 0), 24));
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "65th insert");
  tag = acl_delete(800);
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "delete with 64 changes staged");
  check_acl_state(0, 64, 64, "after stage full");
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, 64, "after the commit");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 63, 1)), 863, STATUS_HIT, "64th rule");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 64, 1)), -1, STATUS_HIT, "refused rule");

  step("rule exists for live, staged insert and staged delete");
  tag = acl_insert(make_rule(1, 800, 1, ACTION_DENY, vrf, FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_RULE_EXISTS, "insert of a live identifier");
  void'(acl_insert(make_rule(1, 900, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 14, 100, 0), 24)));
  tag = acl_insert(make_rule(2, 900, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 14, 101, 0), 24));
  wait_commands();
  check_code(tag, CODE_RULE_EXISTS, "insert of a staged identifier");
  void'(acl_delete(801));
  tag = acl_insert(make_rule(2, 801, 1, ACTION_DENY, vrf, FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_RULE_EXISTS, "insert of an identifier whose delete is staged");

  step("not found");
  tag = acl_delete(12345);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "delete of an absent identifier");
  tag = acl_delete(801);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "second delete of one identifier");
  tag = acl_delete(40000);
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "delete of identifier 40000");

  step("delete of a staged insert");
  void'(acl_insert(make_rule(3, 901, 7, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 14, 102, 0), 24)));
  tag = acl_delete(901);
  wait_commands();
  check_code(tag, CODE_NONE, "delete of a staged insert");
  check_register(REG_ACL_STATE);
  tag = acl_delete(901);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "identifier absent after the delete of its insert");
  void'(acl_commit());
  wait_commands();
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 102, 1)), -1, STATUS_HIT,
              "deleted staged insert never visible");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 100, 1)), 900, STATUS_DENY,
              "staged insert committed");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 1, 1)), -1, STATUS_HIT,
              "committed delete");
  tag = acl_insert(make_rule(3, 901, 7, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 14, 102, 0), 24));
  void'(acl_commit());
  wait_commands();
  check_code(tag, CODE_NONE, "insert of the identifier again");

  step("a full stage refuses the replacement of a deny rule until a discard");
  deny_rule = make_rule(5, 950, 100, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 14, 200, 0), 24);
  replacement = make_rule(6, 951, 100, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 14, 200, 0), 24);
  void'(acl_insert(deny_rule));
  void'(acl_commit());
  for (int k = 0; k < 63; k++)
    void'(acl_insert(make_rule(k % 8, 1000 + k, 1, ACTION_PERMIT, vrf, FAMILY_IPV4,
                               ipv4(10, 15, k, 0), 24)));
  void'(acl_delete(950));
  tag = acl_insert(replacement);
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "replacement with the stage full");
  void'(acl_discard());
  wait_commands();
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 200, 1)), 950, STATUS_DENY,
              "deny rule live after the discard");
  void'(acl_delete(950));
  tag = acl_insert(replacement);
  void'(acl_commit());
  wait_commands();
  check_code(tag, CODE_NONE, "replacement after the discard");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 14, 200, 1)), 951, STATUS_HIT,
              "replacement live");
endtask

// Counter read-and-clear at two increments per clock
task automatic test_acl_counters();
  logic [9:0] vrf;
  acl_rule_t wide;
  acl_rule_t rules[$];
  int ids[$];
  longint sent_packets;
  longint sent_bytes;
  longint read_packets;
  longint read_bytes;
  longint packets;
  longint bytes;
  int unsigned reads;
  logic [15:0] tags[$];
  vrf = 15;
  wide = make_rule(0, 1100, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, 0, 0);
  void'(acl_insert(wide));
  void'(acl_commit());
  wait_commands();

  step("one rule hit by both lanes every clock, read during traffic");
  sent_packets = 0;
  sent_bytes = 0;
  for (int i = 0; i < 20000; i++) begin
    key_data_t key;
    key = acl_key(wide);
    if (random.percent(5)) key = with_addresses(key, random.wide(), random.wide());
    keys[i%2].queue.push_back(key);
    sent_packets++;
    sent_bytes += longint'(key_fields(key).packet_length);
  end
  while (keys[0].busy() || keys[1].busy()) begin
    repeat (150 + random.below(300)) @(negedge clk);
    tags.push_back(counter_read(1100));
  end
  read_counters('{1100}, packets, bytes);
  read_packets = packets;
  read_bytes = bytes;
  foreach (tags[i]) begin
    read_packets += longint'(model.data_of_tag[tags[i]][31:0]);
    read_bytes += longint'(model.data_of_tag[tags[i]][79:32]);
  end
  $display("counters: %0d reads during traffic, %0d packets and %0d bytes read in all",
           tags.size(), read_packets, read_bytes);
  model.check(read_packets == sent_packets && read_bytes == sent_bytes, $sformatf(
              "reads of rule 1100 add up to %0d packets and %0d bytes, sent %0d and %0d",
              read_packets,
              read_bytes,
              sent_packets,
              sent_bytes
              ));

  step("64 rules hit at random, each read at random during traffic");

  // Commit the delete on its own, because 64 inserts fill the stage
  void'(acl_delete(1100));
  void'(acl_commit());
  for (int k = 0; k < 64; k++) begin
    rules.push_back(make_rule(k % 4, 1200 + k, 1, k % 3 ? ACTION_PERMIT : ACTION_DENY, vrf,
                              FAMILY_IPV4, ipv4(10, 15, k, 0), 24));
    ids.push_back(1200 + k);
  end
  foreach (rules[k]) void'(acl_insert(rules[k]));
  void'(acl_commit());
  wait_commands();
  sent_packets = 0;
  sent_bytes = 0;
  tags.delete();
  for (int i = 0; i < 30000; i++) begin
    key_data_t key;
    key = acl_key(rules[random.below(random.percent(50) ? 4 : 64)]);
    keys[i%2].queue.push_back(key);
    sent_packets++;
    sent_bytes += longint'(key_fields(key).packet_length);
  end
  reads = 0;
  while (keys[0].busy() || keys[1].busy()) begin
    repeat (20 + random.below(80)) @(negedge clk);
    tags.push_back(counter_read(random.percent(50) ? 1200 + random.below(4) : 1200 + random.below(
                                64)));
  end
  read_counters(ids, packets, bytes);
  read_packets = packets;
  read_bytes = bytes;
  foreach (tags[i]) begin
    read_packets += longint'(model.data_of_tag[tags[i]][31:0]);
    read_bytes += longint'(model.data_of_tag[tags[i]][79:32]);
  end
  $display("counters: %0d reads during traffic over 64 rules, %0d packets read in all",
           tags.size(), read_packets);
  model.check(read_packets == sent_packets && read_bytes == sent_bytes, $sformatf(
              "reads of 64 rules add up to %0d packets and %0d bytes, sent %0d and %0d",
              read_packets,
              read_bytes,
              sent_packets,
              sent_bytes
              ));

  step("counters after their final read, of a deleted rule and of unused identifiers");
  read_counters('{1100, 1200, 0, 32767}, packets, bytes);
  model.check(packets == 0 && bytes == 0, "counters restart from 0 after a read");
endtask

// Reset with ACL traffic in flight, then accesses in the first cycle out of reset
task automatic test_acl_reset();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  logic [31:0] value;
  logic [1:0] resp;
  vrf = 16;
  for (int round = 0; round < 2; round++) begin
    int unsigned length;
    longint checks_before;
    logic [15:0] tag;
    length = round == 0 ? 1 : 2 + random.below(7);
    step($sformatf("rules, counters and traffic ahead of reset %0d", round));
    rules.delete();
    void'(write_hop(1, 64'h1601));
    void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
    void'(acl_set_tuple(3, make_tuple(FAMILY_IPV4, 0, 16)));
    for (int k = 0; k < 20; k++) begin
      rules.push_back(make_rule(k % 2 ? 3 : 0, 1300 + k, k, k % 2 ? ACTION_DENY : ACTION_PERMIT,
                                vrf, FAMILY_IPV4, ipv4(10, 16, k, 0), 24));
      void'(acl_insert(rules[k]));
    end
    void'(acl_commit());
    for (int k = 0; k < 10; k++) void'(acl_delete(1300 + k));
    results[0].set_backpressure(70, 5, 100);
    start_acl_feeder(rules);
    repeat (500 + random.below(3000)) @(negedge clk);

    // Send one more rule insert and raise reset just after it is taken
    tag = acl_insert(make_rule(0, 1320, 20, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 16, 20, 0), 24));
    wait_taken(tag, $sformatf("ACL reset %0d", round));
    stop_feeder();

    step($sformatf("reset of %0d cycles with keys, rule commands and results in flight", length));
    @(negedge clk);
    check_in_flight(tag, $sformatf("ACL reset %0d", round));
    checks_before = reset_closed_checks;
    raise_reset();
    installed.delete();
    repeat (length) @(negedge clk);
    release_reset();
    results[0].set_backpressure(100, 0, 0);

    // Offer keys, a rule insert and register accesses in the first cycle out of reset
    wait_before_open();
    keys[0].queue.push_back(acl_key(rules[10]));
    keys[1].queue.push_back(acl_key(rules[11]));
    void'(acl_insert(rules[12]));
    access_at_open(32'h2468_0000 + 32'(round), REG_ACL_STATE, 0, $sformatf("ACL reset %0d", round));
    model.check(reset_closed_checks - checks_before == length + gr_pkg::RESET_STAGES, $sformatf(
                "ACL reset %0d: ports checked closed in %0d cycles, expected %0d",
                round,
                reset_closed_checks - checks_before,
                length + gr_pkg::RESET_STAGES
                ));
    registers.read(REG_STATUS, value, resp);
    model.check(!value[0] && resp == RESP_OKAY, $sformatf(
                "STATUS during initialization: seen %08h resp %0d", value, resp));
    model.check(keys[0].busy() && keys[1].busy() && commands.busy(),
                "key and rule insert held during initialization");
    check_init_time($sformatf("ACL reset %0d", round));
    wait_ready();
    wait_commands();
    wait_keys();

    step("after reset: no rule, tuples and counters cleared");
    check_register(REG_STATUS);
    check_acl_state(0, 1, 1, "the insert sent across reset is staged");
    for (int t = 0; t < ACL_TABLES; t++) check_register(12'(REG_ACL_TUPLE + 4 * t));
    void'(acl_discard());
    for (int k = 0; k < 20; k += 3) void'(counter_read(1300 + k));
    wait_commands();
    for (int k = 0; k < 20; k++)
      expect_rule(acl_key(rules[k]), -1, STATUS_MISS, "rule gone after reset", k % 2);
  end
endtask

// Two keys per clock while route and rule commands run, with lookups hitting rules
task automatic test_perf_acl();
  int unsigned key_count;
  int unsigned load_count;
  int unsigned churn_count;
  int unsigned rule_commands;
  int unsigned next_id;
  int live_ids[$];
  longint start;
  longint finish;
  string table_path;
  string churn_path;
  int churn_file;
  bit route_time;
  bit route_watch;
  command_record route_records[$];
  int unsigned next_serial;
  if (!$value$plusargs("keys=%d", key_count)) key_count = 200000;
  if (!$value$plusargs("table=%s", table_path)) table_path = "";
  if (!$value$plusargs("churn_file=%s", churn_path)) churn_path = "";
  route_time = $test$plusargs("route_time");

  step("loading the route table by command");
  if (table_path != "") load_by_command(table_path, load_count);
  else model.check(0, "perf_acl needs +table");
  wait_commands(20000000);

  step("tuples and rules over the keyed VRFs");
  for (int t = 0; t < 8; t++) void'(acl_set_tuple(t, make_tuple(FAMILY_IPV4, 0, t * 2)));
  for (int t = 8; t < 16; t++) void'(acl_set_tuple(t, make_tuple(FAMILY_IPV6, 0, (t - 8) * 2)));
  next_id = 2000;
  for (int batch = 0; batch < 5; batch++) begin
    for (int k = 0; k < 60; k++) begin
      acl_rule_t rule;
      logic family;
      int unsigned table_index;
      family = random.percent(30);
      table_index = random.below(8) + (family ? 8 : 0);
      rule = make_rule(table_index, next_id, random.below(1000), 2'(random.below(4)),
                       10'(random.below(16)), family, address_in(family, 0, 0),
                       2 * (table_index % 8) + random.below(3));
      if (!family) rule.destination[127:32] = '0;
      rule.target = random.percent(20) ? group_target(random.below(4)) :
          hop_target(random.below(256));
      rule.traffic_class = 3'(random.next());
      void'(acl_insert(rule));
      live_ids.push_back(next_id);
      next_id++;
    end
    void'(acl_commit());
    throttle_commands(64, 32);
  end
  wait_commands(2000000);
  $display("perf_acl: %0d rules committed", model.visible_count());

  step("route churn and rule commands with both lanes at two keys per clock");
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  keys[0].set_rate(100, 0, 0);
  keys[1].set_rate(100, 0, 0);
  for (int i = 0; i < key_count / 2; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  key_bubbles[0] = 0;
  key_bubbles[1] = 0;
  count_bubbles = 1;
  start = cycle;
  churn_count = 0;
  rule_commands = 0;

  // Keep every route command that the port admits from here on
  // The open commands are held in admission order, so a serial number at or
  // past next_serial marks a command not seen before.
  route_watch = 1;
  next_serial = model.serial;
  fork
    while (route_watch) begin
      foreach (model.outstanding[i]) begin
        command_record record;
        record = model.outstanding[i];
        if (record.serial >= next_serial) begin
          if (record.engine == ENGINE_ROUTE) route_records.push_back(record);
          next_serial = record.serial + 1;
        end
      end
      @(negedge clk);
    end
  join_none

  churn_file = churn_path != "" ? $fopen(churn_path, "r") : 0;
  if (churn_file == 0) model.check(0, {"cannot open ", churn_path});
  while (keys[0].busy() || keys[1].busy()) begin
    if (churn_file != 0 && churn_command(churn_file)) churn_count++;

    // One rule delete or insert for each route command, a commit every 16
    if (random.percent(50) && live_ids.size() > 100) begin
      int pick;
      pick = random.below(live_ids.size());
      void'(acl_delete(live_ids[pick]));
      live_ids.delete(pick);
    end else begin
      acl_rule_t rule;
      int unsigned table_index;
      table_index = random.below(8);
      rule = make_rule(table_index, next_id, random.below(1000), 2'(random.below(4)),
                       10'(random.below(16)), FAMILY_IPV4, ipv4(random.below(256), 0, 0, 0),
                       2 * table_index + random.below(3));
      rule.target = hop_target(random.below(256));
      void'(acl_insert(rule));
      live_ids.push_back(next_id);
      next_id = next_id == 32767 ? 2000 : next_id + 1;
    end
    rule_commands++;
    if (rule_commands % 16 == 0) begin
      void'(acl_commit());
      rule_commands++;
    end
    throttle_commands(64, 32);
  end
  void'(acl_commit());
  if (churn_file != 0) $fclose(churn_file);
  finish = cycle;
  wait_keys(2000000);
  wait_commands(20000000);
  route_watch = 0;
  count_bubbles = 0;

  // Average route command time with rule commands interleaved
  // A route command is timed from its admission, or from the completion of
  // the route command ahead of it if that is later, to its own completion.
  // The sum is the time that some route command was open, so the stretches
  // with only rule commands open are not charged to the routes.
  if (route_time) begin
    longint busy;
    longint previous_done;
    bit all_done;
    busy = 0;
    previous_done = start;
    all_done = 1;
    foreach (route_records[i]) begin
      if (!route_records[i].completed) all_done = 0;
      busy += route_records[i].done_cycle -
          (route_records[i].issue_cycle > previous_done ? route_records[i].issue_cycle : previous_done);
      previous_done = route_records[i].done_cycle;
    end
    model.check(all_done && route_records.size() == churn_count, $sformatf(
                "%0d route commands timed and completed, %0d queued", route_records.size(),
                churn_count));
    if (route_records.size() != 0)
      $display(
          "measured route command time over %0d churn commands with rule commands between them: %0d cycles each, target 960 (make perf)",
          route_records.size(), busy / longint'(route_records.size()));
    model.check(route_records.size() != 0 && busy / longint'(route_records.size()) <= 960,
                "average route command time within 960 cycles");
  end

  $display(
      "measured key port bubbles over %0d keys at two per clock in the route-ACL build: lane 0 %0d, lane 1 %0d, target 0 (make perf)",
      key_count, key_bubbles[0], key_bubbles[1]);
  $display("perf_acl: %0d route and %0d rule commands in %0d cycles, %0d results with a rule hit",
           churn_count, rule_commands, finish - start, model.acl_hits_seen);
  model.check(key_bubbles[0] == 0 && key_bubbles[1] == 0, "no bubble at two keys per clock");

  // Check one fixed latency per lane and family
  for (int lane = 0; lane < 2; lane++) begin
    for (int family = 0; family < 2; family++) begin
      model.check(latency_count[lane][family] != 0 &&
                      latency_min[lane][family] == latency_max[lane][family] &&
                      latency_max[lane][family] <= 88, $sformatf(
                  "lane %0d family %0d: latency %0d to %0d over %0d results, fixed and at most 88",
                  lane,
                  family,
                  latency_min[lane][family],
                  latency_max[lane][family],
                  latency_count[lane][family]
                  ));
    end
  end
  model.check(model.acl_hits_seen > longint'(key_count / 10), "lookups hit rules during perf_acl");
  model.check(churn_count > 0 && rule_commands > 0, "route and rule commands ran during the keys");
endtask

// Fill every tuple table to 90% by command
task automatic test_acl_load();
  string rules_path;
  string line;
  string word;
  int file;
  int unsigned table_index;
  int unsigned pass;
  int unsigned tuple_value;
  beat_t beats[$];
  beat_t beat;
  acl_rule_t pending[$];
  acl_rule_t by_table[ACL_TABLES][$];
  int unsigned inserted[ACL_TABLES];
  int first_failure[ACL_TABLES];
  int unsigned minimum;
  if (!$value$plusargs("rules=%s", rules_path)) begin
    model.check(0, "acl_load needs +rules");
    return;
  end
  file = $fopen(rules_path, "r");
  if (file == 0) begin
    model.check(0, {"cannot open ", rules_path});
    return;
  end
  for (int t = 0; t < ACL_TABLES; t++) begin
    inserted[t] = 0;
    first_failure[t] = -1;
  end

  // Read tuples and rules
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "tuple %d %h", table_index, tuple_value) == 2)
      void'(acl_set_tuple(table_index, acl_tuple_t'(tuple_value)));
    else begin
      beat_t words[4];
      if ($sscanf(
              line, "rule %d %d %h %h %h %h", table_index, pass, words[0], words[1], words[2], words[3]
          ) != 6)
        continue;
      beats = '{words[0], words[1], words[2], words[3]};
      by_table[table_index].push_back(acl_rule_of(beats));
    end
  end
  $fclose(file);
  wait_commands();

  for (int t = 0; t < ACL_TABLES; t++) begin
    if (t == ACL_TABLES - 1) begin
      step("second pass: delete the rules of table 0 to free their identifiers");
      foreach (by_table[0][i]) begin
        if (model.acl_rules.exists(32'(by_table[0][i].id))) void'(acl_delete(by_table[0][i].id));
        if (i % 60 == 59) begin
          void'(acl_commit());
          wait_commands();
        end
      end
      void'(acl_commit());
      wait_commands();
    end
    step($sformatf("table %0d: inserting %0d rules", t, by_table[t].size()));
    for (int i = 0; i < by_table[t].size(); i += 60) begin
      logic [15:0] tags[$];
      for (int j = i; j < i + 60 && j < by_table[t].size(); j++)
        tags.push_back(acl_insert(by_table[t][j]));
      void'(acl_commit());
      wait_commands(5000000);
      foreach (tags[j]) begin
        if (model.code_of_tag.exists(tags[j]) && model.code_of_tag[tags[j]] == CODE_NONE)
          inserted[t]++;
        else if (first_failure[t] < 0) begin
          first_failure[t] = i + j;
          $display("acl_load: table %0d first failure at rule %0d, code %0d", t, i + j,
                   model.code_of_tag.exists(tags[j]) ? model.code_of_tag[tags[j]] : -1);
        end
      end
    end
    $display("acl_load: table %0d: %0d of %0d rules inserted (%0d%% of %0d slots), first failure %0d",
             t, inserted[t], by_table[t].size(), inserted[t] * 100 / ACL_TABLE_SLOTS,
             ACL_TABLE_SLOTS, first_failure[t]);
    model.check(inserted[t] == by_table[t].size(), $sformatf(
                "table %0d holds every rule of the load", t));

    // Probe a sample of the table's rules
    for (int i = 0; i < 64; i++) keys[i%2].queue.push_back(acl_key(by_table[t][random.below(
                                                               by_table[t].size())]));
    wait_keys();
  end

  minimum = inserted[0];
  for (int t = 0; t < ACL_TABLES; t++) if (inserted[t] < minimum) minimum = inserted[t];
  $display(
      "acl_load: minimum load %0d of %0d slots (%0d.%0d%%), tables 0 to 30 in pass 1 and 31 in pass 2",
      minimum, ACL_TABLE_SLOTS, minimum * 100 / ACL_TABLE_SLOTS,
      minimum * 1000 / ACL_TABLE_SLOTS % 10);
endtask
