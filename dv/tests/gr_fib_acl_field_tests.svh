// ACL field, limit and error code tests

// Hits counted per identifier by the test itself
longint sent_hits[int];
longint sent_bytes_of[int];

// Send one key, count it for the rule it must hit, and check the rule
task automatic expect_counted(key_data_t key, int rule, logic [1:0] status, string what,
                              int lane = 0);
  if (rule >= 0) begin
    sent_hits[rule] = (sent_hits.exists(rule) ? sent_hits[rule] : 0) + 1;
    sent_bytes_of[rule] = (sent_bytes_of.exists(rule) ? sent_bytes_of[rule] : 0) +
        longint'(key_fields(key).packet_length);
  end
  expect_rule(key, rule, status, what, lane);
endtask

// Next hop and traffic class of the last result on a lane
function automatic void check_route_fields(int lane, int next_hop, int traffic_class,
                                           string what);
  result_fields_t result;
  result = model.last_result[lane];
  model.check(32'(result.next_hop) == next_hop && 32'(result.traffic_class) == traffic_class,
              $sformatf("%s: expected next hop %0d and class %0d, seen %s", what, next_hop,
                        traffic_class, result_text(result)));
endfunction

// Read one counter once nothing is in flight and compare it with a count the test kept
task automatic expect_counter(int id, longint packets, longint bytes, string what);
  logic [15:0] tag;
  longint seen_packets;
  longint seen_bytes;
  wait_keys();
  wait_commands();
  tag = counter_read(id);
  wait_commands();
  check_code(tag, CODE_NONE, what);
  seen_packets = model.data_of_tag.exists(tag) ? longint'(model.data_of_tag[tag][31:0]) : -1;
  seen_bytes = model.data_of_tag.exists(tag) ? longint'(model.data_of_tag[tag][79:32]) : -1;
  model.check(seen_packets == packets && seen_bytes == bytes, $sformatf(
              "%s: rule %0d expected %0d packets and %0d bytes, seen %0d and %0d", what, id,
              packets, bytes, seen_packets, seen_bytes));
endtask

// Key with one field changed, for the edges of the hashed fields
function automatic key_data_t key_with(key_data_t key, int source_port = -1,
                                       int destination_port = -1, int protocol = -1,
                                       int dscp = -1);
  key_fields_t fields;
  fields = key_fields(key);
  if (source_port >= 0) fields.source_port = 16'(source_port);
  if (destination_port >= 0) fields.destination_port = 16'(destination_port);
  if (protocol >= 0) fields.protocol = 8'(protocol);
  if (dscp >= 0) fields.dscp = 6'(dscp);
  return key_data_t'({68'd0, fields});
endfunction

// Rule of the last result on a lane
function automatic void check_last_rule(int lane, int rule, logic [1:0] status, string what);
  result_fields_t result;
  result = model.last_result[lane];
  if (rule < 0)
    model.check(!result.acl_hit && result.rule == 0 && result.status == status, $sformatf(
                "%s: expected no rule and status %0d, seen %s", what, status, result_text(result)));
  else
    model.check(result.acl_hit && 32'(result.rule) == rule && result.status == status, $sformatf(
                "%s: expected rule %0d and status %0d, seen %s", what, rule, status,
                result_text(result)));
endfunction

// Keys at a rule on both lanes, counted for the rule that must win
task automatic send_counted(acl_rule_t rule, int count, int winner, logic [1:0] status,
                            string what);
  for (int i = 0; i < count; i++) begin
    key_data_t key;
    key = acl_key(rule);
    if (winner >= 0) begin
      sent_hits[winner] = (sent_hits.exists(winner) ? sent_hits[winner] : 0) + 1;
      sent_bytes_of[winner] = (sent_bytes_of.exists(winner) ? sent_bytes_of[winner] : 0) +
          longint'(key_fields(key).packet_length);
    end
    keys[i%2].queue.push_back(key);
  end
  wait_keys();
  for (int lane = 0; lane < 2; lane++) check_last_rule(lane, winner, status, what);
endtask

function automatic acl_rule_t exact_rule(int unsigned table_index, int unsigned id,
                                         int unsigned rank, logic [1:0] action,
                                         logic [9:0] vrf, logic family,
                                         logic [127:0] source, int unsigned source_length,
                                         logic [127:0] destination,
                                         int unsigned destination_length, int protocol,
                                         int source_port, int destination_port);
  acl_rule_t rule;
  rule = make_rule(table_index, id, rank, action, vrf, family, destination, destination_length);
  rule.source = source;
  rule.source_length = 8'(source_length);
  if (protocol >= 0) begin
    rule.protocol_any = 0;
    rule.protocol = 8'(protocol);
  end
  if (source_port >= 0) begin
    rule.source_port_low = 16'(source_port);
    rule.source_port_high = 16'(source_port);
  end
  if (destination_port >= 0) begin
    rule.destination_port_low = 16'(destination_port);
    rule.destination_port_high = 16'(destination_port);
  end
  return rule;
endfunction

// Tuples that hash the protocol and the ports, and rules longer than their tuple
task automatic test_acl_exact();
  logic [9:0] vrf;
  acl_rule_t rules[int];
  acl_rule_t rule;
  key_data_t key;
  key_data_t base;
  int ids[$];
  acl_rule_t stashed[$];
  vrf = 18;
  void'(write_hop(1, 64'h1801));
  void'(write_hop(2, 64'h1802));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(add_route(vrf, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(1)));
  void'(acl_set_tuple(7, make_tuple(FAMILY_IPV4, 16, 24, 1, 1, 1)));
  void'(acl_set_tuple(8, make_tuple(FAMILY_IPV6, 48, 64, 0, 0, 1)));
  void'(acl_set_tuple(9, make_tuple(FAMILY_IPV4, 0, 8, 1, 0, 0)));
  wait_commands();
  check_register(REG_ACL_TUPLE + 28);
  check_register(REG_ACL_TUPLE + 32);
  check_register(REG_ACL_TUPLE + 36);

  step("rules of three exact tuples, some of one hashed key");
  rules[3100] = exact_rule(7, 3100, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(172, 16, 0, 0), 16,
                           ipv4(10, 18, 7, 0), 24, 6, 1234, 80);
  rules[3101] = exact_rule(7, 3101, 1, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(172, 16, 0, 0), 16,
                           ipv4(10, 18, 7, 0), 24, 6, 1234, 443);
  rules[3101].traffic_class = 2;
  rules[3102] = exact_rule(7, 3102, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(172, 16, 0, 0), 16,
                           ipv4(10, 18, 7, 0), 24, 6, 1235, 80);
  rules[3103] = exact_rule(7, 3103, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(172, 16, 0, 0), 16,
                           ipv4(10, 18, 7, 0), 24, 17, 1234, 80);
  rules[3104] = exact_rule(7, 3104, 20, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(172, 16, 9, 0), 24,
                           ipv4(10, 18, 7, 200), 32, 6, 1234, 80);
  rules[3104].traffic_class = 6;

  // Set prefix bits beyond the lengths and above bit 31, which the hash must drop
  rules[3105] = exact_rule(7, 3105, 1, ACTION_DENY, vrf, FAMILY_IPV4,
                           {96'h1234_5678_9ABC_DEF0_1111_2222, 32'(ipv4(172, 17, 255, 255))}, 16,
                           {96'hFFFF_0000_FFFF_0000_FFFF_0000, 32'(ipv4(10, 18, 8, 77))}, 24, 6,
                           1234, 80);
  rules[3105].dscp_any = 0;
  rules[3105].dscp = 46;
  rules[3110] = exact_rule(8, 3110, 1, ACTION_DENY, vrf, FAMILY_IPV6, {48'h2001_0db8_aaaa, 80'd0},
                           48, {64'h2001_0db8_0000_0001, 64'd0}, 64, -1, -1, 53);
  rules[3110].source_port_low = 1024;
  rules[3111] = exact_rule(8, 3111, 5, ACTION_REMARK, vrf, FAMILY_IPV6,
                           {64'h2001_0db8_aaaa_bbbb, 64'hFFFF}, 64,
                           {64'h2001_0db8_0000_0001, 64'd0}, 64, -1, -1, 53);
  rules[3111].traffic_class = 4;
  rules[3112] = exact_rule(8, 3112, 1, ACTION_REDIRECT, vrf, FAMILY_IPV6,
                           {48'h2001_0db8_aaaa, 80'd0}, 48, {96'h2001_0db8_0000_0002_0000_0000,
                                                             32'd0}, 96, -1, -1, 54);
  rules[3112].target = hop_target(2);
  rules[3120] = exact_rule(9, 3120, 0, ACTION_DENY, vrf, FAMILY_IPV4, 0, 0, ipv4(10, 0, 0, 0), 8,
                           1, -1, -1);
  rules[3121] = exact_rule(9, 3121, 3, ACTION_PERMIT, vrf, FAMILY_IPV4, 0, 0,
                           ipv4(10, 200, 0, 0), 16, 1, -1, -1);
  foreach (rules[id]) begin
    void'(acl_insert(rules[id]));
    ids.push_back(id);
  end
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, ids.size(), "after the commit of the exact rules");

  step("every exact field at its value and one off");
  base = with_addresses(acl_key(rules[3100]), ipv4(10, 18, 7, 9), ipv4(172, 16, 1, 1));
  expect_rule(base, 3100, STATUS_DENY, "every hashed field exact");
  expect_rule(key_with(base, -1, 443), 3101, STATUS_HIT, "destination port of the remark");
  check_route_fields(0, 1, 2, "remark through an exact tuple");
  expect_rule(key_with(base, -1, 79), -1, STATUS_HIT, "destination port 79");
  expect_rule(key_with(base, -1, 81), -1, STATUS_HIT, "destination port 81");
  expect_rule(key_with(base, 1235), 3102, STATUS_DENY, "source port 1235");
  expect_rule(key_with(base, 1233), -1, STATUS_HIT, "source port 1233");
  expect_rule(key_with(base, 1236), -1, STATUS_HIT, "source port 1236");
  expect_rule(key_with(base, -1, -1, 17), 3103, STATUS_DENY, "protocol 17");
  expect_rule(key_with(base, -1, -1, 5), -1, STATUS_HIT, "protocol 5");
  expect_rule(key_with(base, -1, -1, 7), -1, STATUS_HIT, "protocol 7");

  step("source and destination prefixes of the hashed lengths");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 0), ipv4(172, 16, 0, 0)), 3100,
              STATUS_DENY, "lowest addresses of both prefixes");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 255), ipv4(172, 16, 255, 255)),
              3100, STATUS_DENY, "highest addresses of both prefixes");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 9), ipv4(172, 15, 255, 255)), -1,
              STATUS_HIT, "source below the /16");
  expect_rule(with_addresses(base, ipv4(10, 18, 6, 255), ipv4(172, 16, 1, 1)), -1,
              STATUS_HIT, "destination below the /24");
  expect_rule(with_addresses(base, {96'hABCD, 32'(ipv4(10, 18, 7, 9))},
                             {96'h1, 32'(ipv4(172, 16, 1, 1))}), 3100, STATUS_DENY,
              "upper address bits in the key");

  step("a rule longer than its tuple over one of the same hashed key");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 200), ipv4(172, 16, 9, 1)), 3104,
              STATUS_HIT, "/24 and /32 rule inside the tuple's /16 and /24");
  check_route_fields(0, 1, 6, "remark of the longer rule");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 201), ipv4(172, 16, 9, 1)), 3100,
              STATUS_DENY, "destination next to the /32");
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 200), ipv4(172, 16, 10, 1)), 3100,
              STATUS_DENY, "source next to the /24");

  step("prefix bits beyond the lengths in the rule");
  key = with_addresses(key_with(base, -1, -1, -1, 46), ipv4(10, 18, 8, 3), ipv4(172, 17, 0, 1));
  expect_rule(key, 3105, STATUS_DENY, "rule given with host bits and upper bits");
  expect_rule(with_fields(key, 6, 45, key_fields(key).priority_code), -1, STATUS_HIT, "DSCP 45");
  expect_rule(with_addresses(key, ipv4(10, 18, 9, 3), ipv4(172, 17, 0, 1)), -1, STATUS_HIT,
              "destination in the next /24");
  expect_rule(with_addresses(key, ipv4(10, 18, 8, 3), ipv4(172, 18, 0, 1)), -1, STATUS_HIT,
              "source in the next /16");

  step("IPv6 tuple with hashed source and destination and an exact port");
  rule = rules[3110];
  key = with_addresses(key_with(acl_key(rule), 2000, 53), {64'h2001_0db8_0000_0001, 64'h9},
                       {48'h2001_0db8_aaaa, 16'h0001, 64'h5});
  expect_rule(key, 3110, STATUS_DENY, "IPv6 exact port 53");
  expect_rule(with_ports(key, 1024, -1), 3110, STATUS_DENY, "source port 1024");
  expect_rule(with_ports(key, 1023, -1), -1, STATUS_HIT, "source port 1023");
  expect_rule(with_ports(key, -1, 52), -1, STATUS_HIT, "destination port 52");
  expect_rule(with_ports(key, -1, 54), -1, STATUS_HIT, "destination port 54");
  expect_rule(with_addresses(key, {64'h2001_0db8_0000_0001, 64'h9},
                             {48'h2001_0db8_aaab, 80'd5}), -1, STATUS_HIT,
              "source in the next /48");
  expect_rule(with_addresses(key, {64'h2001_0db8_0000_0003, 64'h9},
                             {48'h2001_0db8_aaaa, 80'd5}), -1, STATUS_HIT,
              "destination in another /64");
  expect_rule(with_addresses(key, {64'h2001_0db8_0000_0001, 64'h9},
                             {64'h2001_0db8_aaaa_bbbb, 64'h77}), 3111, STATUS_HIT,
              "/64 source rule of higher rank");
  check_route_fields(0, 1, 4, "IPv6 remark");
  key = with_addresses(with_ports(key, -1, 54), {96'h2001_0db8_0000_0002_0000_0000, 32'h1234},
                       {48'h2001_0db8_aaaa, 80'd5});
  expect_rule(key, 3112, STATUS_HIT, "/96 redirect in a /64 tuple");
  check_route_fields(0, 2, key_fields(key).priority_code, "IPv6 redirect to next hop 2");
  expect_rule(with_ports(key, -1, 53), -1, STATUS_HIT, "/96 destination with port 53");
  expect_rule(with_addresses(key, {96'h2001_0db8_0000_0002_0000_0001, 32'h1234},
                             {48'h2001_0db8_aaaa, 80'd5}), -1, STATUS_HIT,
              "destination outside the /96 in the same /64");

  step("protocol-exact tuple without prefixes");
  key = random_key(vrf, FAMILY_IPV4, ipv4(10, 5, 5, 5));
  expect_rule(with_fields(key, 1, 0, 0), 3120, STATUS_DENY, "protocol 1 under 10/8");
  expect_rule(with_fields(key, 2, 0, 0), -1, STATUS_HIT, "protocol 2 under 10/8");
  expect_rule(with_fields(key, 0, 0, 0), -1, STATUS_HIT, "protocol 0 under 10/8");
  key = random_key(vrf, FAMILY_IPV4, ipv4(10, 200, 1, 1));
  expect_rule(with_fields(key, 1, 0, 0), 3121, STATUS_HIT, "/16 rule of higher rank");
  key = random_key(vrf, FAMILY_IPV4, ipv4(11, 5, 5, 5));
  expect_rule(with_fields(key, 1, 0, 0), -1, STATUS_MISS, "protocol 1 outside 10/8");

  step("random keys at the rules, one field moved by one");
  for (int i = 0; i < 3000; i++) begin
    key_fields_t fields;
    rule = rules[ids[random.below(ids.size())]];
    fields = key_fields(acl_key(rule));
    case (random.below(6))
      0: fields.source_port += 16'(random.percent(50) ? 1 : -1);
      1: fields.destination_port += 16'(random.percent(50) ? 1 : -1);
      2: fields.protocol += 8'(random.percent(50) ? 1 : -1);
      3: fields.dscp += 6'(random.percent(50) ? 1 : -1);
      default: ;
    endcase
    keys[i%2].queue.push_back(key_data_t'({68'd0, fields}));
    if (i % 256 == 255) wait_keys();
  end
  wait_keys();

  step("the shorter rule of a hashed key wins once the longer is deleted");
  void'(acl_delete(3104));
  void'(acl_delete(3111));
  void'(acl_delete(3100));
  void'(acl_commit());
  wait_commands();
  expect_rule(with_addresses(base, ipv4(10, 18, 7, 200), ipv4(172, 16, 9, 1)), -1,
              STATUS_HIT, "after the delete of rules 3104 and 3100");
  expect_rule(key_with(base, -1, 443), 3101, STATUS_HIT, "rule 3101 of the key kept");
  expect_rule(key_with(base, 1235), 3102, STATUS_DENY, "rule 3102 of the key kept");
  expect_rule(with_addresses(key_with(acl_key(rules[3110]), 2000, 53), {64'h2001_0db8_0000_0001, 64'h9},
                             {64'h2001_0db8_aaaa_bbbb, 64'h77}), 3110, STATUS_DENY,
              "after the delete of rule 3111");

  // Fill both buckets of one hashed key
  // Twelve rules of one key leave at least four in the stash, which every key
  // of the table is compared with, so only there does a key one off in a
  // hashed field meet a rule of that field's value.
  step("rules of one hashed key in the stash, each exact field one off");
  for (int k = 0; k < 12; k++) begin
    rule = exact_rule(7, 3130 + k, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(172, 20, 0, 0), 16,
                      ipv4(10, 18, 20, k), 32, 6, 1234, 80);
    void'(acl_insert(rule));
    stashed.push_back(rule);
  end
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, ids.size() - 3 + stashed.size(), "after the commit of one full key");
  foreach (stashed[k]) begin
    key = acl_key(stashed[k]);
    expect_rule(key, 3130 + k, STATUS_DENY, $sformatf("rule %0d of the full key", 3130 + k));
    expect_rule(key_with(key, -1, -1, 7), -1, STATUS_HIT, $sformatf(
                "protocol 7 at rule %0d", 3130 + k));
    expect_rule(key_with(key, -1, -1, 5), -1, STATUS_HIT, $sformatf(
                "protocol 5 at rule %0d", 3130 + k));
    expect_rule(key_with(key, 1235), -1, STATUS_HIT, $sformatf(
                "source port 1235 at rule %0d", 3130 + k));
    expect_rule(key_with(key, -1, 79), -1, STATUS_HIT, $sformatf(
                "destination port 79 at rule %0d", 3130 + k));
  end
endtask

// Counters belong to identifiers, across deletes, inserts and staged changes
task automatic test_acl_counter_ids();
  logic [9:0] vrf;
  acl_rule_t first;
  acl_rule_t second;
  acl_rule_t third;
  acl_rule_t discarded;
  vrf = 19;
  sent_hits.delete();
  sent_bytes_of.delete();
  void'(write_hop(1, 64'h1901));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  first = make_rule(0, 3000, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 19, 1, 0), 24);
  second = make_rule(1, 3000, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 19, 2, 0), 24);
  third = make_rule(2, 3000, 1, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(10, 19, 4, 0), 24);
  third.traffic_class = 7;
  discarded = make_rule(0, 3001, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 19, 3, 0), 24);
  void'(acl_insert(first));
  void'(acl_commit());
  wait_commands();

  step("hits of a live rule and of the same rule with its delete staged");
  send_counted(first, 300, 3000, STATUS_HIT, "live rule");
  void'(acl_delete(3000));
  wait_commands();
  send_counted(first, 200, 3000, STATUS_HIT, "rule with its delete staged");

  step("no hits once the delete is committed");
  void'(acl_commit());
  wait_commands();
  send_counted(first, 100, -1, STATUS_HIT, "deleted rule");

  step("a new rule of the same identifier adds to the unread count");
  void'(acl_insert(second));
  wait_commands();
  send_counted(second, 100, -1, STATUS_HIT, "staged insert");
  void'(acl_commit());
  wait_commands();
  send_counted(second, 150, 3000, STATUS_DENY, "second rule of the identifier");
  void'(acl_delete(3000));
  void'(acl_commit());
  wait_commands();
  check_acl_state(0, 0, 0, "identifier absent before its read");
  expect_counter(3000, 650, sent_bytes_of[3000], "read of an absent identifier");
  expect_counter(3000, 0, 0, "second read of the identifier");

  step("a third rule of the identifier counts from the read");
  void'(acl_insert(third));
  void'(acl_commit());
  wait_commands();
  sent_hits.delete();
  sent_bytes_of.delete();
  send_counted(third, 80, 3000, STATUS_HIT, "third rule of the identifier");
  check_route_fields(0, 1, 7, "remark of the third rule on lane 0");
  check_route_fields(1, 1, 7, "remark of the third rule on lane 1");
  expect_counter(3000, 80, sent_bytes_of[3000], "read of the third rule");

  step("an identifier whose insert was discarded counts nothing");
  void'(acl_insert(discarded));
  wait_commands();
  send_counted(discarded, 100, -1, STATUS_HIT, "staged insert of 3001");
  void'(acl_discard());
  wait_commands();
  send_counted(discarded, 50, -1, STATUS_HIT, "discarded insert of 3001");
  expect_counter(3001, 0, 0, "read of a discarded identifier");

  step("both lanes at full rate on the identifier");
  sent_hits.delete();
  sent_bytes_of.delete();
  send_counted(third, 4000, 3000, STATUS_HIT, "4,000 keys at the third rule");
  expect_counter(3000, 4000, sent_bytes_of[3000], "read after 4,000 keys");
endtask

// Field values at their limits, and fields that the action ignores
task automatic test_acl_limits();
  acl_rule_t rules[int];
  acl_rule_t rule;
  logic [15:0] tag;
  key_data_t key;
  result_fields_t result;
  sent_hits.delete();
  sent_bytes_of.delete();
  void'(write_hop(1, 64'h0101));
  void'(write_hop(2, 64'h0202));
  void'(write_hop(3, 64'h0303));
  void'(write_hop(16'hFFFF, 64'hFFFF_0000_FFFF_0001));
  void'(member_command(OP_MEMBER_ADD, 12'hFFF, 2));
  void'(member_command(OP_MEMBER_ADD, 12'hFFF, 3));
  void'(add_route(1023, FAMILY_IPV4, 16, ipv4(10, 23, 0, 0), hop_target(1)));
  void'(add_route(1023, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(1)));
  void'(add_route(0, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(acl_set_tuple(31, make_tuple(FAMILY_IPV6, 0, 32)));
  void'(barrier());
  wait_commands();

  step("rules at the identifier, rank, VRF, table and target limits");
  rules[0] = make_rule(0, 0, 16'hFFFF, ACTION_REDIRECT, 1023, FAMILY_IPV4, ipv4(10, 23, 1, 0), 24);
  rules[0].target = hop_target(16'hFFFF);
  rules[0].traffic_class = 5;
  rules[32767] = make_rule(0, 32767, 16'hFFFF, ACTION_DENY, 1023, FAMILY_IPV4,
                           ipv4(10, 23, 1, 0), 24);
  rules[32766] = make_rule(0, 32766, 0, ACTION_REMARK, 1023, FAMILY_IPV4, ipv4(10, 23, 2, 0), 24);
  rules[32766].traffic_class = 7;
  rules[32766].target = group_target(12'hFFF);
  rules[32765] = make_rule(0, 32765, 0, ACTION_PERMIT, 1023, FAMILY_IPV4, ipv4(10, 23, 2, 128), 25);
  rules[1] = make_rule(31, 1, 100, ACTION_REDIRECT, 1023, FAMILY_IPV6, {48'h2001_0db8_0001, 80'd0},
                       48);
  rules[1].target = group_target(12'hFFF);
  rules[2] = make_rule(31, 2, 100, ACTION_REDIRECT, 1023, FAMILY_IPV6, {32'h2001_0db9, 96'd0}, 32);
  rules[2].target = hop_target(16'hFFFF);
  rules[3] = make_rule(0, 3, 1, ACTION_PERMIT, 0, FAMILY_IPV4, ipv4(10, 0, 5, 0), 24);
  rules[3].target = hop_target(2);
  rules[3].traffic_class = 6;
  rules[4] = make_rule(0, 4, 1, ACTION_DENY, 0, FAMILY_IPV4, ipv4(10, 0, 6, 0), 24);
  rules[4].target = group_target(12'hFFF);
  rules[4].traffic_class = 3;
  rules[5] = make_rule(0, 5, 1, ACTION_REDIRECT, 0, FAMILY_IPV4, ipv4(10, 0, 7, 0), 24);
  rules[5].target = hop_target(3);
  rules[5].traffic_class = 7;
  rules[6] = make_rule(0, 6, 1, ACTION_REMARK, 0, FAMILY_IPV4, ipv4(10, 0, 8, 0), 24);
  rules[6].target = hop_target(2);
  rules[6].traffic_class = 0;
  foreach (rules[id]) void'(acl_insert(rules[id]));
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, rules.size(), "after the commit of the limit rules");

  step("identifiers 0 and 32767 at rank 65535, redirect to next hop 65535");
  for (int i = 0; i < 20; i++) begin
    key = acl_key(rules[0]);
    expect_counted(key, 0, STATUS_HIT, "identifier 0 over 32767 at equal rank", i % 2);
    result = model.last_result[i%2];
    model.check(result.next_hop == 16'hFFFF && !result.ecmp && result.length == 16 &&
                    result.data == 64'hFFFF_0000_FFFF_0001 &&
                    result.traffic_class == key_fields(key).priority_code, $sformatf(
                "redirect to next hop 65535 under a /16 route: seen %s", result_text(result)));
  end

  step("rank 0 ties at the top identifiers, remark to class 7");
  for (int i = 0; i < 20; i++) begin
    key = with_fields(random_key(1023, FAMILY_IPV4, ipv4(10, 23, 2, random.below(128))), 0, 0, 0);
    expect_counted(key, 32766, STATUS_HIT, "remark rule below .128", i % 2);
    check_route_fields(i % 2, 1, 7, "remark with an ignored group target");
    key = with_fields(random_key(1023, FAMILY_IPV4, ipv4(10, 23, 2, 128 + random.below(128))), 0,
                      0, 0);
    expect_counted(key, 32765, STATUS_HIT, "identifier 32765 over 32766 at rank 0", i % 2);
    check_route_fields(i % 2, 1, 0, "permit keeps the key priority");
  end

  step("IPv6 rules of table 31, redirect to group 4095 and to next hop 65535");
  for (int i = 0; i < 20; i++) begin
    key = acl_key(rules[1]);
    expect_counted(key, 1, STATUS_HIT, "redirect to group 4095", i % 2);
    result = model.last_result[i%2];
    model.check(result.ecmp && result.group == 12'hFFF && result.next_hop inside {2, 3} &&
                    result.data == (result.next_hop == 2 ? 64'h0202 : 64'h0303) &&
                    result.length == 32, $sformatf(
                "redirect to group 4095: seen %s", result_text(result)));
    key = acl_key(rules[2]);
    expect_counted(key, 2, STATUS_HIT, "redirect to next hop 65535 without a route", i % 2);
    result = model.last_result[i%2];
    model.check(result.next_hop == 16'hFFFF && result.length == 0 && !result.default_route &&
                    !result.ecmp && result.group == 0 && result.data == 64'hFFFF_0000_FFFF_0001,
                $sformatf("redirect without a route: seen %s", result_text(result)));
  end

  step("target and class fields that the action ignores, VRF 0");
  for (int i = 0; i < 20; i++) begin
    key = with_fields(acl_key(rules[3]), 6, 0, 3'(i));
    expect_counted(key, 3, STATUS_HIT, "permit with a target and a class", i % 2);
    check_route_fields(i % 2, 1, i % 8, "permit ignores its target and class");
    key = with_fields(acl_key(rules[4]), 6, 0, 3'(i));
    expect_counted(key, 4, STATUS_DENY, "deny with a target and a class", i % 2);
    result = model.last_result[i%2];
    model.check(result.next_hop == 0 && result.data == 0 && !result.ecmp && result.group == 0 &&
                    32'(result.traffic_class) == i % 8, $sformatf(
                "deny ignores its target and class: seen %s", result_text(result)));
    key = with_fields(acl_key(rules[5]), 6, 0, 3'(i));
    expect_counted(key, 5, STATUS_HIT, "redirect with a class", i % 2);
    check_route_fields(i % 2, 3, i % 8, "redirect ignores its class");
    key = with_fields(acl_key(rules[6]), 6, 0, 3'(7 - i % 8));
    expect_counted(key, 6, STATUS_HIT, "remark to class 0 with a target", i % 2);
    check_route_fields(i % 2, 1, 0, "remark ignores its target");
  end

  step("VRF and family must equal the rule's");
  expect_rule(random_key(0, FAMILY_IPV4, ipv4(10, 23, 1, 1)), -1, STATUS_HIT,
              "VRF 0 key at a VRF 1023 rule");
  expect_rule(random_key(1022, FAMILY_IPV4, ipv4(10, 23, 1, 1)), -1, STATUS_MISS,
              "VRF 1022 key at a VRF 1023 rule");
  expect_rule(random_key(1023, FAMILY_IPV6, ipv4(10, 23, 1, 1)), -1, STATUS_MISS,
              "IPv6 key with the address of an IPv4 rule");
  expect_rule(random_key(1023, FAMILY_IPV4, {32'h2001_0db8, 16'h0001, 80'd0}), -1, STATUS_MISS,
              "IPv4 key with the address of an IPv6 rule");

  step("counters of the limit identifiers");
  foreach (rules[id])
    expect_counter(id, sent_hits.exists(id) ? sent_hits[id] : 0,
                   sent_bytes_of.exists(id) ? sent_bytes_of[id] : 0, $sformatf(
                   "counter of identifier %0d", id));

  // Identifiers 32768 and 65535 alias rules 0 and 32767 in their low 15 bits
  step("deletes of identifiers 32768 and 65535");
  tag = acl_delete(32768);
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "delete of identifier 32768");
  tag = acl_delete(65535);
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "delete of identifier 65535");
  check_acl_state(1, 0, rules.size(), "after the refused deletes");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 1, "commit after the refused deletes");
  expect_rule(acl_key(rules[0]), 0, STATUS_HIT, "identifier 0 after the refused deletes");

  // Rule 32767 shows only once rule 0 has gone
  tag = acl_delete(0);
  wait_commands();
  check_code(tag, CODE_NONE, "delete of identifier 0");
  void'(acl_commit());
  wait_commands();
  check_acl_state(0, 0, rules.size() - 1, "after the delete of identifier 0");
  expect_rule(acl_key(rules[0]), 32767, STATUS_DENY, "identifier 32767 after the refused deletes");
endtask

// Error codes at the stage limit, and staged entries that leave no rule
task automatic test_acl_order();
  logic [9:0] vrf;
  acl_rule_t live;
  acl_rule_t crowded[$];
  acl_rule_t rule;
  logic [15:0] tag;
  logic [15:0] tags[$];
  int unsigned present;
  vrf = 20;
  void'(write_hop(1, 64'h2001));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(acl_set_tuple(10, make_tuple(FAMILY_IPV4, 0, 16)));
  void'(acl_set_tuple(12, make_tuple(FAMILY_IPV4, 0, 24)));
  wait_commands();

  step("a live rule and 24 rules of one hashed key");
  live = make_rule(0, 3200, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 20, 1, 0), 24);
  void'(acl_insert(live));
  for (int k = 0; k < ACL_BUCKET_SLOTS + ACL_STASH; k++) begin
    crowded.push_back(make_rule(10, 3300 + k, 1, ACTION_PERMIT, vrf, FAMILY_IPV4,
                                ipv4(10, 21, k, 0), 24));
    tags.push_back(acl_insert(crowded[k]));
  end
  void'(acl_commit());
  wait_commands();
  foreach (tags[k]) check_code(tags[k], CODE_NONE, $sformatf("rule %0d of one key", k + 1));
  present = 1 + ACL_BUCKET_SLOTS + ACL_STASH;
  check_acl_state(1, 0, present, "after the commit");

  step("a staged delete keeps its slot, so a full key stays full");
  void'(acl_delete(3300));
  tag = acl_insert(make_rule(10, 3330, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 21, 200, 0), 24));
  wait_commands();
  check_code(tag, CODE_TABLE_FULL, "insert into a full key with a delete of the key staged");
  check_acl_state(1, 1, present, "after table full");
  void'(acl_discard());
  wait_commands();

  step("32 inserts withdrawn by their deletes fill the stage");
  for (int k = 0; k < ACL_STAGE_LIMIT / 2; k++) begin
    rule = make_rule(12, 3400 + k, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 22, k, 0), 24);
    tags.push_back(acl_insert(rule));
    tags.push_back(acl_delete(3400 + k));
  end
  wait_commands();
  check_acl_state(1, ACL_STAGE_LIMIT, present, "64 entries of withdrawn inserts");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 22, 5, 1)), -1, STATUS_HIT,
              "withdrawn insert never visible");

  step("codes in their order with the stage full");
  rule = live;
  rule.source_port_low = 2;
  rule.source_port_high = 1;
  tag = acl_insert(rule);
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "bad field of a present identifier with the stage full");
  tag = acl_insert(live);
  wait_commands();
  check_code(tag, CODE_RULE_EXISTS, "insert of a live identifier with the stage full");
  tag = acl_insert(make_rule(10, 3331, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 21, 201, 0), 24));
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "insert into a full key with the stage full");
  tag = acl_insert(make_rule(0, 3332, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 20, 2, 0), 24));
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "insert that fits with the stage full");
  tag = acl_delete(3400);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "delete of a withdrawn identifier with the stage full");
  tag = acl_delete(3500);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "delete of an absent identifier with the stage full");
  tag = acl_delete(3200);
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "delete of a live identifier with the stage full");
  check_acl_state(1, ACL_STAGE_LIMIT, present, "after the refused commands");
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);
  check_register(REG_IRQ_STATUS);

  step("a table whose staged inserts were withdrawn takes a new tuple");
  tag = acl_set_tuple(12, make_tuple(FAMILY_IPV6, 64, 0));
  wait_commands();
  check_code(tag, CODE_NONE, "tuple of a table with withdrawn inserts only");
  check_register(REG_ACL_TUPLE + 48);
  tag = acl_set_tuple(10, make_tuple(FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_TABLE_BUSY, "tuple of a table with live rules");

  step("a commit of withdrawn inserts only");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 0, "commit of 64 withdrawn entries");
  check_acl_state(0, 0, present, "after the commit of withdrawn entries");
  expect_rule(acl_key(live), 3200, STATUS_DENY, "live rule after the commit");
  expect_rule(acl_key(crowded[0]), 3300, STATUS_HIT, "first rule of the key after the commit");

  step("a discard of withdrawn inserts only");
  rule = make_rule(0, 3401, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 22, 1, 0), 24);
  void'(acl_insert(rule));
  void'(acl_delete(3401));
  tag = acl_discard();
  wait_commands();
  check_no_change(tag, 0, "discard of two withdrawn entries");
  check_acl_state(0, 0, present, "after the discard of withdrawn entries");

  step("the stage takes 64 changes again");
  tags.delete();
  tags.push_back(acl_delete(3200));
  for (int k = 1; k < ACL_STAGE_LIMIT; k++)
    tags.push_back(acl_insert(make_rule(k % 8, 3500 + k, 1, ACTION_PERMIT, vrf, FAMILY_IPV4,
                                        ipv4(10, 23, k, 0), 24)));
  tag = acl_insert(make_rule(0, 3600, 1, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 24, 0, 0), 24));
  wait_commands();
  foreach (tags[k]) check_code(tags[k], CODE_NONE, $sformatf("change %0d after the commit", k + 1));
  check_code(tag, CODE_STAGE_FULL, "65th change");
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, present + ACL_STAGE_LIMIT - 2, "after the commit of 64 changes");
  expect_rule(acl_key(live), -1, STATUS_HIT, "deleted live rule");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 23, 63, 1)), 3563, STATUS_HIT, "63rd insert");

  // Stage two deletes, then fill the stage with withdrawn inserts
  step("a second delete of a staged delete with the stage full");
  tags.delete();
  tags.push_back(acl_delete(3501));
  tags.push_back(acl_delete(3502));
  for (int k = 0; k < ACL_STAGE_LIMIT / 2 - 1; k++) begin
    tags.push_back(acl_insert(make_rule(13 + k % 16, 3700 + k, 1, ACTION_DENY, vrf, FAMILY_IPV4,
                                        ipv4(10, 25, k, 0), 24)));
    tags.push_back(acl_delete(3700 + k));
  end
  wait_commands();
  foreach (tags[k]) check_code(tags[k], CODE_NONE, $sformatf("change %0d of the full stage", k + 1));
  check_register(REG_ACL_STATE);
  tag = acl_delete(3501);
  wait_commands();
  check_code(tag, CODE_NOT_FOUND, "second delete of an identifier with the stage full");
  tag = acl_delete(3503);
  wait_commands();
  check_code(tag, CODE_STAGE_FULL, "first delete of an identifier with the stage full");
  void'(acl_discard());
  wait_commands();
  check_acl_state(1, 0, present + ACL_STAGE_LIMIT - 2, "after the discard of the full stage");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 23, 1, 1)), 3501, STATUS_HIT,
              "rule 3501 kept by the discard");
endtask

// ACL tests
`GR_TEST("acl_registers", test_acl_registers())
`GR_TEST("acl_actions", test_acl_actions())
`GR_TEST("acl_priority", test_acl_priority())
`GR_TEST("acl_ranges", test_acl_ranges())
`GR_TEST("acl_tuple", test_acl_tuple())
`GR_TEST("acl_stash", test_acl_stash())
`GR_TEST("acl_commit", test_acl_commit())
`GR_TEST("acl_discard", test_acl_discard())
`GR_TEST("acl_generation", test_acl_generation())
`GR_TEST("acl_stage", test_acl_stage())
`GR_TEST("acl_counters", test_acl_counters())
`GR_TEST("acl_reset", test_acl_reset())
`GR_TEST("acl_exact", test_acl_exact())
`GR_TEST("acl_counter_ids", test_acl_counter_ids())
`GR_TEST("acl_limits", test_acl_limits())
`GR_TEST("acl_order", test_acl_order())
`GR_TEST("perf_acl", test_perf_acl())
`GR_TEST("acl_load", test_acl_load())
