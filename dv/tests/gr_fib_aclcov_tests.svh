// ACL coverage tests

// One table filled to 90% of its slots with rules of distinct hashed keys
task automatic test_acl_fill();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  bit used[logic [31:0]];
  int unsigned target;
  int unsigned inserted;
  int unsigned refused;
  logic [15:0] tags[$];
  bit generation;
  vrf = 21;
  generation = 0;
  target = (ACL_TABLE_SLOTS * 9 + 9) / 10;

  // Give the table a /24 destination tuple
  void'(write_hop(1, 64'h2101));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(acl_set_tuple(6, make_tuple(FAMILY_IPV4, 0, 24)));
  wait_commands();

  // Draw distinct /24 prefixes under 10/8
  while (rules.size() < target) begin
    logic [31:0] prefix;
    prefix = 32'(ipv4(10, random.below(256), random.below(256), 0));
    if (used.exists(prefix)) continue;
    used[prefix] = 1;
    rules.push_back(make_rule(6, 2000 + rules.size(), 1 + random.below(60000),
                              random.percent(20) ? ACTION_DENY : ACTION_PERMIT, vrf, FAMILY_IPV4,
                              128'(prefix), 24));
  end

  // Insert in batches, with keys on the rules inserted so far
  step($sformatf("inserting %0d rules into table 6 (%0d slots)", target, ACL_TABLE_SLOTS));
  inserted = 0;
  refused = 0;
  for (int first = 0; first < rules.size(); first += 60) begin
    tags.delete();
    for (int index = first; index < first + 60 && index < rules.size(); index++)
      tags.push_back(acl_insert(rules[index]));
    void'(acl_commit());
    generation = !generation;
    for (int count = 0; count < 40; count++)
      keys[count%2].queue.push_back(acl_key(rules[random.below(first + tags.size())]));
    wait_commands(5000000);
    foreach (tags[index]) begin
      if (model.code_of_tag.exists(tags[index]) && model.code_of_tag[tags[index]] == CODE_NONE)
        inserted++;
      else refused++;
    end
    if (first % 300 == 0) step($sformatf("%0d rules inserted, %0d refused", inserted, refused));
  end
  wait_keys();
  model.check(refused == 0, $sformatf(
              "every insert below 90%% load succeeds: %0d inserted, %0d refused", inserted, refused
              ));

  // Probe every rule from both lanes
  step("probing every rule");
  foreach (rules[index]) keys[index%2].queue.push_back(acl_key(rules[index]));
  wait_keys();

  // Delete every rule and check that none is left
  step("deleting every rule");
  for (int first = 0; first < rules.size(); first += 60) begin
    for (int index = first; index < first + 60 && index < rules.size(); index++)
      void'(acl_delete(rules[index].id));
    void'(acl_commit());
    generation = !generation;
    for (int count = 0; count < 40; count++)
      keys[count%2].queue.push_back(acl_key(rules[random.below(rules.size())]));
    wait_commands(5000000);
  end
  wait_keys();
  for (int count = 0; count < 200; count++)
    keys[count%2].queue.push_back(acl_key(rules[random.below(rules.size())]));
  wait_keys();
  check_acl_state(generation, 0, 0, "after every rule is deleted");
endtask

// Rule insert framing, withdrawn inserts in the staged list, and counter reads held back
task automatic test_acl_edges();
  logic [9:0] vrf;
  acl_rule_t first;
  acl_rule_t second;
  acl_rule_t third;
  beat_t head;
  logic [15:0] tag;
  logic [15:0] tags[$];
  longint accepted;
  longint packets;
  longint bytes;
  bit generation;
  vrf = 22;
  generation = 0;
  void'(write_hop(1, 64'h2201));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 22, 0, 0), hop_target(1)));
  wait_commands();

  step("rule inserts of one and two beats");
  head = '0;
  tags.push_back(raw_command(OP_ACL_INSERT, 1, head));
  tags.push_back(raw_command(OP_ACL_INSERT, 2, head));
  wait_commands();
  foreach (tags[index])
    check_code(tags[index], CODE_BAD_FRAME, $sformatf("rule insert of %0d beats", index + 1));
  check_acl_state(generation, 0, 0, "after the short inserts");

  // Withdraw an insert ahead of other staged changes, then commit
  step("commit with a withdrawn insert first in the staged list");
  first = make_rule(0, 700, 5, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 22, 1, 0), 24);
  second = make_rule(0, 701, 5, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 22, 2, 0), 24);
  third = make_rule(1, 702, 7, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 22, 3, 0), 24);
  void'(acl_insert(first));
  tag = acl_delete(700);
  void'(acl_insert(second));
  void'(acl_insert(third));
  wait_commands();
  check_code(tag, CODE_NONE, "delete of a staged insert");
  check_acl_state(generation, 4, 2, "withdrawn insert and two inserts staged");
  tag = acl_commit();
  wait_commands();
  generation = !generation;
  check_no_change(tag, 0, "commit of four entries");
  check_acl_state(generation, 0, 2, "after the commit");
  expect_rule(acl_key(first), -1, STATUS_HIT, "withdrawn insert");
  expect_rule(acl_key(second), 701, STATUS_HIT, "second insert", 1);
  expect_rule(acl_key(third), 702, STATUS_DENY, "third insert");

  // Repeat for a discard, with a staged delete behind the withdrawn insert
  step("discard with a withdrawn insert first in the staged list");
  void'(acl_insert(first));
  void'(acl_delete(700));
  void'(acl_delete(701));
  tag = acl_discard();
  wait_commands();
  check_no_change(tag, 0, "discard of three entries");
  check_acl_state(generation, 0, 2, "after the discard");
  expect_rule(acl_key(first), -1, STATUS_HIT, "insert withdrawn before the discard", 1);
  expect_rule(acl_key(second), 701, STATUS_HIT, "delete discarded");

  // Hold the completion port during counter reads
  step("counter reads with the completion port held");
  read_counters('{701, 702}, packets, bytes);
  for (int count = 0; count < 400; count++)
    keys[count%2].queue.push_back(acl_key(count % 3 == 0 ? third : second));
  wait_keys();
  completions.paused = 1;
  accepted = commands.beats_sent;
  tags.delete();
  for (int count = 0; count < 40; count++) tags.push_back(counter_read(count % 2 ? 701 : 702));
  repeat (2000) @(negedge clk);
  model.check(model.outstanding.size() != 0, "counter reads wait while completions are held");
  $display("counter reads: %0d of 40 accepted while completions were held",
           commands.beats_sent - accepted);
  completions.paused = 0;
  wait_commands();
  foreach (tags[index]) check_code(tags[index], CODE_NONE, $sformatf("counter read %0d", index));
  read_counters('{701, 702}, packets, bytes);
  foreach (tags[index])
    if (model.data_of_tag.exists(tags[index])) packets += longint'(model.data_of_tag[tags[index]][31:0]);
  model.check(packets == 400, $sformatf("counter reads add up to 400 packets, seen %0d", packets));
endtask

`GR_TEST("acl_fill", test_acl_fill())
`GR_TEST("acl_edges", test_acl_edges())
