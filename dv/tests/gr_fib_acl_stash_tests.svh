// ACL stash race tests

acl_rule_t stream_rules[$];
int unsigned stream_next[2];
bit stream_on;

// Rule of hashed key 10.<block>.7.0 under a tuple of destination length 24
function automatic acl_rule_t key_rule(int unsigned table_index, int unsigned id, int unsigned rank,
                                       logic [9:0] vrf, int unsigned block, int unsigned host);
  return make_rule(table_index, id, rank, host % 3 == 1 ? ACTION_DENY : ACTION_PERMIT, vrf,
                   FAMILY_IPV4, ipv4(10, block, 7, host), 32);
endfunction

// Stimulus check: the rules share one pair of buckets in the model's tuples
function automatic void check_one_key(acl_rule_t rules[$], int unsigned count, string what);
  for (int k = 1; k < count; k++)
    model.check(model.hashed_key(rules[k]) == model.hashed_key(rules[0]),
                $sformatf("stimulus: %s rule %0d has a hashed key of its own", what, k));
endfunction

function automatic logic [1:0] rule_status(acl_rule_t rule);
  return rule.action == ACTION_DENY ? STATUS_DENY : STATUS_HIT;
endfunction

// Send keys on both lanes in every cycle, walking through the rules in turn
task automatic rule_stream();
  while (stream_on) begin
    for (int lane = 0; lane < 2; lane++) begin
      while (keys[lane].queue.size() < 4) begin
        keys[lane].queue.push_back(acl_key(stream_rules[stream_next[lane] % stream_rules.size()]));
        stream_next[lane]++;
      end
    end
    @(negedge clk);
  end
endtask

// Lane 0 starts at rule phase and lane 1 at the rule after it
function automatic void start_rule_stream(acl_rule_t rules[$], int unsigned phase);
  stream_rules = rules;
  stream_next[0] = phase;
  stream_next[1] = phase + 1;
  stream_on = 1;
  fork
    rule_stream();
  join_none
endfunction

task automatic stop_rule_stream();
  stream_on = 0;
  @(negedge clk);
  @(negedge clk);
  wait_keys();
endtask

function automatic void report_counts(string name);
  $display("%s: %0d keys checked (lane 0 %0d, lane 1 %0d), %0d commands", name,
           model.results_checked[0] + model.results_checked[1], model.results_checked[0],
           model.results_checked[1], model.serial);
endfunction

// Route under every rule, so a permit hit reads as a hit
task automatic stash_route(logic [9:0] vrf);
  void'(write_hop(1, 64'hF001));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  wait_commands();
endtask

// Keys on every rule of a full bucket pair in every cycle of the moves and the stash write.
// Each round uses a fresh table with the same history, so the writes fall in the same cycles,
// and shifts the stream by two rules, so that every rule is looked up in every cycle of them
// in one of the rounds.
task automatic test_acl_stash_race();
  logic [9:0] vrf;
  logic [15:0] tag;
  int unsigned rounds;
  vrf = 21;
  rounds = 5;
  stash_route(vrf);
  for (int round = 0; round < rounds; round++) begin
    acl_rule_t rules[$];
    int unsigned table_index;
    table_index = 8 + round;
    void'(acl_set_tuple(table_index, make_tuple(FAMILY_IPV4, 0, 24)));
    for (int k = 0; k < 10; k++)
      rules.push_back(key_rule(table_index, 1000 + 16 * round + k, 1 + k, vrf, 40 + round, k));
    wait_commands();
    check_one_key(rules, 10, "stash race");

    step($sformatf("round %0d: eight rules fill both buckets of their key in table %0d", round,
                   table_index));
    for (int k = 0; k < 8; k++) void'(acl_insert(rules[k]));
    void'(acl_commit());
    wait_commands();

    for (int k = 8; k < 10; k++) begin
      step($sformatf("round %0d: rule %0d of the key moves rules into the stash, stream phase %0d",
                     round, k + 1, 2 * round));
      start_rule_stream(rules, 2 * round);
      tag = acl_insert(rules[k]);
      void'(acl_commit());
      wait_commands();
      repeat (20) @(negedge clk);
      stop_rule_stream();
      check_code(tag, CODE_NONE, $sformatf("round %0d: rule %0d of one key", round, k + 1));
    end

    // Check each rule once more on its own
    for (int k = 0; k < 10; k++)
      expect_rule(acl_key(rules[k]), 32'(rules[k].id), rule_status(rules[k]),
                  $sformatf("round %0d: rule %0d after the stash writes", round, k + 1), k % 2);
  end
  check_acl_state(1, 0, 10 * rounds, "after every round");
  report_counts("acl_stash_race");
endtask

// Sixteen inserts whose moves end in the stash, with both lanes at full rate throughout
task automatic test_acl_stash_moves();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  acl_rule_t others[$];
  acl_rule_t streamed[$];
  logic [15:0] tags[$];
  int unsigned table_index;
  vrf = 22;
  table_index = 13;
  stash_route(vrf);
  void'(acl_set_tuple(table_index, make_tuple(FAMILY_IPV4, 0, 24)));
  for (int k = 0; k < 24; k++) rules.push_back(key_rule(table_index, 1200 + k, 1 + k, vrf, 60, k));
  for (int k = 0; k < 32; k++)
    others.push_back(make_rule(table_index, 1240 + k, 50, k % 2 ? ACTION_DENY : ACTION_PERMIT, vrf,
                               FAMILY_IPV4, ipv4(10, 61, k, 1), 32));
  wait_commands();
  check_one_key(rules, 24, "stash moves");

  step("32 rules of other keys and eight of one key, the two buckets of that key full");
  foreach (others[k]) void'(acl_insert(others[k]));
  for (int k = 0; k < 8; k++) void'(acl_insert(rules[k]));
  void'(acl_commit());
  wait_commands();

  step("16 more rules of the key, each ending a path of moves in the stash, keys at full rate");
  streamed = rules;
  for (int k = 0; k < 8; k++) streamed.push_back(others[4 * k]);
  key_bubbles[0] = 0;
  key_bubbles[1] = 0;
  count_bubbles = 1;
  start_rule_stream(streamed, 0);
  for (int k = 8; k < 24; k++) begin
    tags.push_back(acl_insert(rules[k]));
    void'(acl_commit());
  end
  wait_commands();
  repeat (20) @(negedge clk);
  count_bubbles = 0;
  stop_rule_stream();
  foreach (tags[i]) check_code(tags[i], CODE_NONE, $sformatf("rule %0d of one key", i + 9));
  $display("acl_stash_moves: key port bubbles lane 0 %0d, lane 1 %0d", key_bubbles[0],
           key_bubbles[1]);
  model.check(key_bubbles[0] == 0 && key_bubbles[1] == 0,
              "no key port bubble while the moves run");

  step("every rule once more on its own");
  foreach (rules[k])
    expect_rule(acl_key(rules[k]), 32'(rules[k].id), rule_status(rules[k]), "rule of the key", k % 2);
  foreach (others[k])
    expect_rule(acl_key(others[k]), 32'(others[k].id), rule_status(others[k]), "rule of another key",
                k % 2);
  check_acl_state(1, 0, 56, "after the stash inserts");
  report_counts("acl_stash_moves");
endtask

// A commit queued right behind staged inserts that land in the stash.
// A live rule of rank 1 in table 31 covers every key, so a lookup that sees the deletes of a
// commit without its inserts returns that rule, which neither full view gives.
task automatic test_acl_commit_race();
  logic [9:0] vrf;
  acl_rule_t cover_rule;
  vrf = 23;
  stash_route(vrf);
  void'(acl_set_tuple(31, make_tuple(FAMILY_IPV4, 0, 8)));
  cover_rule = make_rule(31, 1500, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8);
  void'(acl_insert(cover_rule));
  void'(acl_commit());
  wait_commands();

  for (int round = 0; round < 8; round++) begin
    acl_rule_t old_rules[$];
    acl_rule_t new_rules[$];
    acl_rule_t streamed[$];
    logic [15:0] tags[$];
    int unsigned table_index;
    int unsigned replaced;
    table_index = 16 + round;
    replaced = round % 4 + 1;
    void'(acl_set_tuple(table_index, make_tuple(FAMILY_IPV4, 0, 24)));
    for (int k = 0; k < 8; k++)
      old_rules.push_back(key_rule(table_index, 1600 + 32 * round + k, 10 + k, vrf, 80 + round, k));

    // Replacements on the hosts of the deleted rules, then rules on new hosts
    for (int k = 0; k <= round; k++)
      new_rules.push_back(key_rule(table_index, 1616 + 32 * round + k, 30 + k, vrf, 80 + round,
                                   k < replaced ? k : 20 + k));

    begin
      acl_rule_t everyone[$];
      everyone = old_rules;
      foreach (new_rules[k]) everyone.push_back(new_rules[k]);
      wait_commands();
      check_one_key(everyone, everyone.size(), "commit race");
    end

    step($sformatf("round %0d: eight rules fill both buckets of their key in table %0d", round,
                   table_index));
    foreach (old_rules[k]) void'(acl_insert(old_rules[k]));
    void'(acl_commit());
    wait_commands();

    step($sformatf("round %0d: %0d deletes, %0d inserts into the stash and the commit right behind",
                   round, replaced, new_rules.size()));
    streamed = old_rules;
    foreach (new_rules[k]) if (k >= replaced) streamed.push_back(new_rules[k]);
    start_rule_stream(streamed, round);
    for (int k = 0; k < replaced; k++) void'(acl_delete(old_rules[k].id));
    foreach (new_rules[k]) tags.push_back(acl_insert(new_rules[k]));
    void'(acl_commit());
    wait_commands();
    repeat (40) @(negedge clk);
    stop_rule_stream();
    foreach (tags[i]) check_code(tags[i], CODE_NONE, $sformatf("round %0d: staged insert %0d", round, i));

    foreach (new_rules[k])
      expect_rule(acl_key(new_rules[k]), 32'(new_rules[k].id), rule_status(new_rules[k]),
                  $sformatf("round %0d: new rule after the commit", round), k % 2);
    for (int k = replaced; k < 8; k++)
      expect_rule(acl_key(old_rules[k]), 32'(old_rules[k].id), rule_status(old_rules[k]),
                  $sformatf("round %0d: kept rule after the commit", round), k % 2);
  end
  $display("acl_commit_race: %0d old and %0d new views seen where they differ",
           model.acl_old_answers, model.acl_new_answers);
  report_counts("acl_commit_race");
endtask

`GR_TEST("acl_stash_race", test_acl_stash_race())
`GR_TEST("acl_stash_moves", test_acl_stash_moves())
`GR_TEST("acl_commit_race", test_acl_commit_race())
