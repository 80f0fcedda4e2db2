// ACL tests of the route-ACL build

// Queue ACL commands and mirror them into the plan
function automatic logic [15:0] acl_insert(acl_rule_t rule);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.acl_insert(rule);
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] acl_command(logic [7:0] opcode, int unsigned table_index = 0,
                                            int unsigned field = 0);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.acl_single(opcode, 5'(table_index), 20'(field));
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] acl_delete(int unsigned id);
  return acl_command(OP_ACL_DELETE, 0, id);
endfunction

function automatic logic [15:0] acl_commit();
  return acl_command(OP_ACL_COMMIT);
endfunction

function automatic logic [15:0] acl_discard();
  return acl_command(OP_ACL_DISCARD);
endfunction

function automatic logic [15:0] acl_set_tuple(int unsigned table_index, acl_tuple_t tuple);
  return acl_command(OP_ACL_TUPLE, table_index, 32'(tuple));
endfunction

function automatic logic [15:0] counter_read(int unsigned id);
  return acl_command(OP_COUNTER_READ, 0, id);
endfunction

function automatic acl_tuple_t make_tuple(logic family, int unsigned source_length,
                                          int unsigned destination_length, bit protocol = 0,
                                          bit source_port = 0, bit destination_port = 0);
  acl_tuple_t tuple;
  tuple.family = family;
  tuple.source_length = 8'(source_length);
  tuple.destination_length = 8'(destination_length);
  tuple.protocol_exact = protocol;
  tuple.source_port_exact = source_port;
  tuple.destination_port_exact = destination_port;
  return tuple;
endfunction

// Rule on a destination prefix, every other field any
function automatic acl_rule_t make_rule(int unsigned table_index, int unsigned id,
                                        int unsigned rank, logic [1:0] action, logic [9:0] vrf,
                                        logic family, logic [127:0] destination,
                                        int unsigned destination_length);
  acl_rule_t rule;
  rule = acl_rule_any(5'(table_index), 16'(id), vrf, family);
  rule.rank = 16'(rank);
  rule.action = action;
  rule.destination = destination;
  rule.destination_length = 8'(destination_length);
  return rule;
endfunction

// Random key that the rule matches
function automatic key_data_t acl_key(acl_rule_t rule);
  key_fields_t fields;
  fields = key_fields(random_key(rule.vrf, rule.family, '0));
  fields.destination = address_in(rule.family, rule.destination, 32'(rule.destination_length));
  fields.source = address_in(rule.family, rule.source, 32'(rule.source_length));
  fields.source_port = 16'(32'(rule.source_port_low) + random.below(
      32'(rule.source_port_high) - 32'(rule.source_port_low) + 1));
  fields.destination_port = 16'(32'(rule.destination_port_low) + random.below(
      32'(rule.destination_port_high) - 32'(rule.destination_port_low) + 1));
  if (!rule.protocol_any) fields.protocol = rule.protocol;
  fields.dscp = 6'(random.next());
  if (!rule.dscp_any) fields.dscp = rule.dscp;
  if (!rule.priority_any) fields.priority_code = rule.priority_code;
  fields.packet_length = 16'(40 + random.below(1461));
  return key_data_t'({68'd0, fields});
endfunction

function automatic key_data_t with_ports(key_data_t key, int source_port, int destination_port);
  key_fields_t fields;
  fields = key_fields(key);
  if (source_port >= 0) fields.source_port = 16'(source_port);
  if (destination_port >= 0) fields.destination_port = 16'(destination_port);
  return key_data_t'({68'd0, fields});
endfunction

function automatic key_data_t with_fields(key_data_t key, logic [7:0] protocol, logic [5:0] dscp,
                                          logic [2:0] priority_code);
  key_fields_t fields;
  fields = key_fields(key);
  fields.protocol = protocol;
  fields.dscp = dscp;
  fields.priority_code = priority_code;
  return key_data_t'({68'd0, fields});
endfunction

function automatic key_data_t with_addresses(key_data_t key, logic [127:0] destination,
                                             logic [127:0] source);
  key_fields_t fields;
  fields = key_fields(key);
  fields.destination = destination;
  fields.source = source;
  return key_data_t'({68'd0, fields});
endfunction

// Completion code of one command, after it completed
function automatic void check_code(logic [15:0] tag, logic [7:0] code, string what);
  int seen;
  seen = model.code_of_tag.exists(tag) ? int'(model.code_of_tag[tag]) : -1;
  model.check(seen == int'(code), $sformatf("%s: expected code %0d, seen %0d", what, code, seen));
endfunction

function automatic void check_no_change(logic [15:0] tag, bit expected, string what);
  model.check(model.no_change_of_tag.exists(tag) && model.no_change_of_tag[tag] == expected,
              $sformatf("%s: expected no-change %0d", what, expected));
endfunction

// Read ACL_STATE and compare it with values the test states itself
task automatic check_acl_state(bit generation, int unsigned staged, int unsigned present,
                               string what);
  logic [31:0] value;
  logic [1:0] resp;
  registers.read(REG_ACL_STATE, value, resp);
  model.check(value == {16'(present), 8'(staged), 7'd0, generation} && resp == RESP_OKAY,
              $sformatf(
              "%s: ACL_STATE expected generation %0d staged %0d present %0d, seen %08h",
              what,
              generation,
              staged,
              present,
              value
              ));
  check_register(REG_ACL_STATE);
endtask

// Send one key on a lane and check what the result says about the rule
task automatic expect_rule(key_data_t key, int rule, logic [1:0] status, string what,
                           int lane = 0);
  result_fields_t result;
  keys[lane].queue.push_back(key);
  wait_keys();
  result = model.last_result[lane];
  if (rule < 0)
    model.check(!result.acl_hit && result.rule == 0 && result.status == status, $sformatf(
                "%s: expected no rule and status %0d, seen %s", what, status, result_text(result)));
  else
    model.check(result.acl_hit && 32'(result.rule) == rule && result.status == status, $sformatf(
                "%s: expected rule %0d and status %0d, seen %s",
                what,
                rule,
                status,
                result_text(
                    result
                )
                ));
endtask

// Read every counter once nothing is in flight, so the sums must be exact
task automatic read_counters(int ids[$], output longint packets, output longint bytes);
  logic [15:0] tags[$];
  wait_keys();
  wait_commands();
  foreach (ids[i]) tags.push_back(counter_read(ids[i]));
  wait_commands();
  packets = 0;
  bytes   = 0;
  foreach (ids[i]) begin
    model.check(model.unread_packets(ids[i]) == 0, $sformatf(
                "rule %0d: the reads add up to the %0d packets counted", ids[i], model.left_packets.exists(
                    ids[i]) ? model.left_packets[ids[i]] : 0));
    if (model.data_of_tag.exists(tags[i])) begin
      packets += longint'(model.data_of_tag[tags[i]][31:0]);
      bytes += longint'(model.data_of_tag[tags[i]][79:32]);
    end
  end
endtask

function automatic void start_acl_feeder(acl_rule_t rules[$]);
  feeder_focus.delete();
  foreach (rules[i])
  feeder_focus.push_back('{rules[i].vrf, rules[i].family, 32'(rules[i].destination_length),
                           rules[i].destination});
  feeder_focus_percent = 90;
  start_feeder();
endfunction

function automatic int unsigned family_bits(logic family);
  return family == FAMILY_IPV6 ? 128 : 32;
endfunction

// Registers of the ACL state
task automatic test_acl_registers();
  logic [15:0] tag;
  step("ACL registers after initialization");
  check_register(REG_BUILD);
  check_register(REG_STATUS);
  check_acl_state(0, 0, 0, "after initialization");
  for (int t = 0; t < ACL_TABLES; t++) check_register(12'(REG_ACL_TUPLE + 4 * t));

  step("tuple writes and read-only registers");
  void'(acl_set_tuple(3, make_tuple(FAMILY_IPV4, 16, 24, 1, 0, 1)));
  void'(acl_set_tuple(31, make_tuple(FAMILY_IPV6, 128, 64, 0, 1, 0)));
  wait_commands();
  check_register(REG_ACL_TUPLE + 12);
  check_register(REG_ACL_TUPLE + 124);
  write_register(REG_ACL_STATE, 32'hFFFF_FFFF);
  write_register(REG_ACL_TUPLE + 12, 32'h0);
  check_register(REG_ACL_STATE);
  check_register(REG_ACL_TUPLE + 12);

  step("staged, committed and present counts");
  void'(acl_insert(make_rule(0, 5, 1, ACTION_PERMIT, 1, FAMILY_IPV4, ipv4(10, 0, 0, 0), 8)));
  void'(acl_insert(make_rule(0, 6, 1, ACTION_DENY, 1, FAMILY_IPV4, ipv4(11, 0, 0, 0), 8)));
  wait_commands();
  check_acl_state(0, 2, 2, "two staged inserts");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 0, "commit of two inserts");
  check_acl_state(1, 0, 2, "after the first commit");
  void'(acl_delete(5));
  wait_commands();
  check_acl_state(1, 1, 2, "one staged delete");
  void'(acl_commit());
  wait_commands();
  check_acl_state(0, 0, 1, "after the second commit");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 1, "commit with nothing staged");
  check_acl_state(0, 0, 1, "after an empty commit");
  tag = acl_discard();
  wait_commands();
  check_no_change(tag, 1, "discard with nothing staged");
  check_register(REG_COMMANDS);
  check_register(REG_ERR_COUNT);
endtask

// Every action, with and without a route
task automatic test_acl_actions();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  int ids[$];
  bit routed[$];
  longint packets;
  longint bytes;
  vrf = 5;
  for (int hop = 1; hop < 9; hop++) void'(write_hop(16'(hop), 64'hA000 + 64'(hop)));
  void'(member_command(OP_MEMBER_ADD, 7, 2));
  void'(member_command(OP_MEMBER_ADD, 7, 3));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(1)));
  void'(add_route(vrf, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(1)));
  void'(acl_set_tuple(1, make_tuple(FAMILY_IPV6, 0, 32)));
  void'(barrier());
  wait_commands();

  step("one rule of each action, under a route and outside it");
  for (int family = 0; family < 2; family++) begin
    for (int with_route = 0; with_route < 2; with_route++) begin
      for (int action = 0; action < 6; action++) begin
        acl_rule_t rule;
        logic [127:0] destination;
        int unsigned id;
        id = 100 * (family + 1) + 10 * with_route + action;
        if (family == FAMILY_IPV4)
          destination = with_route ? ipv4(10, 1, action + 1, 0) : ipv4(20, 1, action + 1, 0);
        else
          destination = {
            with_route ? 32'h2001_0db8 : 32'h2001_0db9, 16'(action + 1), 80'd0
          };
        rule = make_rule(family, id, 10, ACTION_PERMIT, vrf, 1'(family), destination,
                         family == FAMILY_IPV4 ? 24 : 48);
        case (action)
          1: rule.action = ACTION_DENY;
          2: begin
            rule.action = ACTION_REDIRECT;
            rule.target = hop_target(4);
          end
          3: begin
            rule.action = ACTION_REDIRECT;
            rule.target = group_target(7);
          end
          4: begin
            rule.action = ACTION_REDIRECT;
            rule.target = group_target(9);
          end
          5: begin
            rule.action = ACTION_REMARK;
            rule.traffic_class = 5;
          end
          default: ;
        endcase
        rules.push_back(rule);
        routed.push_back(with_route);
        ids.push_back(id);
        void'(acl_insert(rule));
      end
    end
  end
  void'(acl_commit());
  wait_commands();
  check_acl_state(1, 0, rules.size(), "after the commit");

  step("keys at every rule on both lanes");
  for (int round = 0; round < 8; round++) begin
    foreach (rules[i]) begin
      keys[0].queue.push_back(acl_key(rules[i]));
      keys[1].queue.push_back(acl_key(rules[i]));
    end
  end
  wait_keys();

  step("each action as the specification states it");
  foreach (rules[i]) begin
    key_data_t key;
    key_fields_t fields;
    result_fields_t result;
    bit ok;
    key = acl_key(rules[i]);
    fields = key_fields(key);
    keys[0].queue.push_back(key);
    wait_keys();
    result = model.last_result[0];
    ok = result.acl_hit && result.rule == rules[i].id;
    case (i % 6)
      0: ok &= result.status == (routed[i] ? STATUS_HIT : STATUS_MISS) &&
          result.next_hop == (routed[i] ? 1 : 0) && result.traffic_class == fields.priority_code;
      1: ok &= result.status == STATUS_DENY && result.next_hop == 0 && result.data == 0 &&
          result.length == 0 && result.traffic_class == fields.priority_code;
      2: ok &= result.status == STATUS_HIT && result.next_hop == 4 && !result.ecmp &&
          result.length == (routed[i] ? (fields.family ? 32 : 16) : 0) && !result.default_route &&
          result.data == 64'hA004;
      3: ok &= result.status == STATUS_HIT && result.ecmp && result.group == 7 &&
          result.next_hop inside {2, 3};
      4: ok &= result.status == STATUS_MISS && !result.ecmp && result.next_hop == 0;
      default: ok &= result.traffic_class == 5 &&
          result.status == (routed[i] ? STATUS_HIT : STATUS_MISS);
    endcase
    model.check(ok, $sformatf("rule %0d action %0d %s a route: seen %s", rules[i].id, i % 6,
                              routed[i] ? "under" : "outside", result_text(result)));
  end

  step("keys that match no rule keep the route result");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(10, 1, 200, 1)), -1, STATUS_HIT, "IPv4 route only");
  expect_rule(random_key(vrf, FAMILY_IPV4, ipv4(30, 1, 1, 1)), -1, STATUS_MISS, "IPv4 nothing");
  expect_rule(random_key(vrf, FAMILY_IPV6, {32'h2001_0db8, 16'h00FF, 80'd1}), -1, STATUS_HIT,
              "IPv6 route only");
  expect_rule(random_key(vrf + 1, FAMILY_IPV4, ipv4(10, 1, 1, 1)), -1, STATUS_MISS,
              "other VRF");

  step("counters of every rule");
  read_counters(ids, packets, bytes);
  model.check(packets == 17 * longint'(rules.size()), $sformatf(
              "%0d packets read over every rule, expected %0d", packets, 17 * rules.size()));
endtask

// Rank first, then the lower identifier, whatever the table
task automatic test_acl_priority();
  logic [9:0] vrf;
  acl_rule_t rule;
  logic [127:0] inside_source;
  logic [127:0] outside_source;
  vrf = 6;
  inside_source = ipv4(172, 9, 1, 1);
  outside_source = ipv4(8, 8, 8, 8);
  for (int hop = 1; hop < 4; hop++) void'(write_hop(16'(hop), 64'hB000 + 64'(hop)));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(acl_set_tuple(1, make_tuple(FAMILY_IPV4, 8, 16)));
  void'(acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 24, 1)));
  wait_commands();

  step("overlapping rules in five tables");
  void'(acl_insert(make_rule(0, 100, 5, ACTION_PERMIT, vrf, FAMILY_IPV4, 0, 0)));
  rule = make_rule(1, 50, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 2, 0, 0), 16);
  rule.source = ipv4(172, 0, 0, 0);
  rule.source_length = 8;
  void'(acl_insert(rule));
  rule = make_rule(2, 40, 10, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(10, 2, 3, 0), 24);
  rule.traffic_class = 6;
  rule.protocol_any = 0;
  rule.protocol = 6;
  void'(acl_insert(rule));
  rule = make_rule(0, 60, 20, ACTION_REDIRECT, vrf, FAMILY_IPV4, ipv4(10, 4, 0, 0), 16);
  rule.target = hop_target(2);
  void'(acl_insert(rule));
  void'(acl_insert(make_rule(3, 61, 20, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 4, 0, 0), 16)));
  void'(acl_insert(make_rule(0, 71, 30, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 5, 0, 0), 16)));
  void'(acl_insert(make_rule(5, 70, 30, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 5, 0, 0), 16)));
  rule = make_rule(0, 80, 16'hFFFF, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(10, 6, 0, 0), 16);
  rule.traffic_class = 1;
  void'(acl_insert(rule));
  void'(acl_insert(make_rule(3, 81, 16'hFFFE, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 6, 0, 0),
                             16)));
  void'(acl_insert(make_rule(3, 90, 0, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 0, 0), 16)));
  void'(acl_commit());
  wait_commands();

  step("winners by rank and identifier");
  expect_rule(with_fields(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 3, 9), inside_source
              ), 6, 0, 2), 40, STATUS_HIT, "equal rank, lower identifier in a later table");
  expect_rule(with_fields(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 3, 9), inside_source
              ), 17, 0, 2), 50, STATUS_DENY, "protocol misses the remark");
  expect_rule(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 9, 9), inside_source), 50,
              STATUS_DENY, "deny alone");
  expect_rule(with_fields(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 3, 9), outside_source
              ), 6, 0, 2), 40, STATUS_HIT, "source misses the deny");
  expect_rule(with_fields(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 3, 9), outside_source
              ), 17, 0, 2), 100, STATUS_HIT, "only the wide permit");
  expect_rule(random_key(vrf, 0, ipv4(10, 4, 1, 1)), 60, STATUS_HIT, "tie in tables 0 and 3");
  expect_rule(random_key(vrf, 0, ipv4(10, 5, 1, 1)), 70, STATUS_DENY, "tie in tables 0 and 5");
  expect_rule(random_key(vrf, 0, ipv4(10, 6, 1, 1)), 80, STATUS_HIT, "rank 65535 over 65534");
  expect_rule(random_key(vrf, 0, ipv4(10, 7, 1, 1)), 100, STATUS_HIT, "rank 5 over rank 0");
  expect_rule(random_key(vrf, 0, ipv4(99, 7, 1, 1)), 100, STATUS_MISS, "permit without route");

  step("random keys over the rules on both lanes");
  for (int i = 0; i < 3000; i++) begin
    keys[i%2].queue.push_back(with_addresses(random_key(vrf, 0, 0),
                                             ipv4(10, random.below(9), random.below(5), 1),
                                             random.percent(50) ? inside_source : outside_source));
    if (i % 256 == 255) wait_keys();
  end
  wait_keys();

  step("the runner-up wins once the winner is deleted");
  void'(acl_delete(40));
  void'(acl_delete(70));
  void'(acl_delete(80));
  void'(acl_commit());
  wait_commands();
  expect_rule(with_fields(with_addresses(random_key(vrf, 0, 0), ipv4(10, 2, 3, 9), inside_source
              ), 6, 0, 2), 50, STATUS_DENY, "after the delete of rule 40");
  expect_rule(random_key(vrf, 0, ipv4(10, 5, 1, 1)), 71, STATUS_HIT, "after the delete of rule 70");
  expect_rule(random_key(vrf, 0, ipv4(10, 6, 1, 1)), 81, STATUS_DENY,
              "after the delete of rule 80");
endtask

// Wildcards, port ranges at their edges, and IPv4 rules with upper address bits
task automatic test_acl_ranges();
  logic [9:0] vrf;
  acl_rule_t rule;
  acl_rule_t rules[int];
  key_data_t key;
  vrf = 7;
  void'(write_hop(1, 64'hC001));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(acl_set_tuple(1, make_tuple(FAMILY_IPV6, 0, 0)));
  wait_commands();

  step("rules with ranges, exact fields and prefixes at their edges");
  rules[299] = make_rule(0, 299, 0, ACTION_PERMIT, vrf, FAMILY_IPV4, 0, 0);
  rules[200] = make_rule(0, 200, 10, ACTION_PERMIT, vrf, FAMILY_IPV4, ipv4(10, 7, 0, 0), 24);
  rules[200].source_port_low = 1000;
  rules[200].source_port_high = 2000;
  rules[201] = make_rule(0, 201, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 1, 0), 24);
  rules[201].destination_port_high = 0;
  rules[202] = make_rule(0, 202, 10, ACTION_REMARK, vrf, FAMILY_IPV4, ipv4(10, 7, 2, 0), 24);
  rules[202].destination_port_low = 16'hFFFF;
  rules[202].traffic_class = 3;
  rules[203] = make_rule(0, 203, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 3, 0), 24);
  rules[203].protocol_any = 0;
  rules[203].protocol = 17;
  rules[203].dscp_any = 0;
  rules[203].dscp = 10;
  rules[203].priority_any = 0;
  rules[203].priority_code = 5;
  rules[204] = make_rule(0, 204, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 4, 0), 24);
  rules[204].destination_port_low = 80;
  rules[204].destination_port_high = 80;
  rules[204].source_port_low = 16'hFFFF;
  rules[205] = make_rule(0, 205, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 5, 0), 24);
  rules[205].destination[127:32] = {32'hDEAD_BEEF, 32'h0123_4567, 32'h89AB_CDEF};
  rules[205].source = {96'h5555_AAAA_5555_AAAA_5555_AAAA, 32'hC0A8_0000};
  rules[205].source_length = 16;
  rules[206] = make_rule(0, 206, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 6, 7), 32);
  rules[207] = make_rule(0, 207, 10, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 7, 7, 0), 25);
  rules[207].destination[6:0] = 7'h7F;
  rules[210] = make_rule(1, 210, 10, ACTION_DENY, vrf, FAMILY_IPV6, {32'h2001_0db8, 96'd5}, 128);
  rules[211] = make_rule(1, 211, 10, ACTION_DENY, vrf, FAMILY_IPV6, {32'h2001_0db8, 32'h1, 64'd0},
                         65);
  rules[212] = make_rule(1, 212, 9, ACTION_DENY, vrf, FAMILY_IPV6, 0, 0);
  rules[212].source = {1'b1, 127'd0};
  rules[212].source_length = 1;
  foreach (rules[id]) void'(acl_insert(rules[id]));
  void'(acl_commit());
  wait_commands();

  step("source port range 1000 to 2000");
  key = acl_key(rules[200]);
  expect_rule(with_ports(key, 999, -1), 299, STATUS_HIT, "source port low - 1");
  expect_rule(with_ports(key, 1000, -1), 200, STATUS_HIT, "source port low");
  expect_rule(with_ports(key, 2000, -1), 200, STATUS_HIT, "source port high");
  expect_rule(with_ports(key, 2001, -1), 299, STATUS_HIT, "source port high + 1");
  expect_rule(with_ports(key, 0, -1), 299, STATUS_HIT, "source port 0");
  expect_rule(with_ports(key, 65535, -1), 299, STATUS_HIT, "source port 65535");

  step("destination ports 0 and 65535");
  key = acl_key(rules[201]);
  expect_rule(with_ports(key, -1, 0), 201, STATUS_DENY, "destination port 0");
  expect_rule(with_ports(key, -1, 1), 299, STATUS_HIT, "destination port 1");
  expect_rule(with_ports(key, -1, 65535), 299, STATUS_HIT, "destination port 65535 below 0");
  key = acl_key(rules[202]);
  expect_rule(with_ports(key, -1, 65535), 202, STATUS_HIT, "destination port 65535");
  expect_rule(with_ports(key, -1, 65534), 299, STATUS_HIT, "destination port 65534");
  expect_rule(with_ports(key, -1, 0), 299, STATUS_HIT, "destination port 0 above 65535");
  key = acl_key(rules[204]);
  expect_rule(with_ports(key, 65535, 80), 204, STATUS_DENY, "exact ports");
  expect_rule(with_ports(key, 65535, 79), 299, STATUS_HIT, "destination port 79");
  expect_rule(with_ports(key, 65535, 81), 299, STATUS_HIT, "destination port 81");
  expect_rule(with_ports(key, 65534, 80), 299, STATUS_HIT, "source port 65534");

  step("exact protocol, DSCP and priority");
  key = acl_key(rules[203]);
  expect_rule(with_fields(key, 17, 10, 5), 203, STATUS_DENY, "every field exact");
  expect_rule(with_fields(key, 16, 10, 5), 299, STATUS_HIT, "protocol off by one");
  expect_rule(with_fields(key, 17, 11, 5), 299, STATUS_HIT, "DSCP off by one");
  expect_rule(with_fields(key, 17, 10, 4), 299, STATUS_HIT, "priority off by one");

  step("IPv4 rules and keys with upper address bits");
  for (int i = 0; i < 8; i++) begin
    logic [127:0] destination;
    logic [127:0] source;
    destination = random.wide();
    source = random.wide();
    destination[31:0] = 32'(ipv4(10, 7, 5, random.below(256)));
    source[31:0] = {16'hC0A8, 16'(random.next())};
    expect_rule(with_addresses(key, destination, source), 205, STATUS_DENY,
                "upper bits in the rule and the key");
    source[31:16] = 16'hC0A9;
    expect_rule(with_addresses(key, destination, source), 299, STATUS_HIT,
                "source outside the /16 with upper bits");
  end
  key = random_key(vrf, FAMILY_IPV4, 0);
  expect_rule(with_addresses(key, {96'hFFFF, 32'(ipv4(10, 7, 6, 7))}, 0), 206, STATUS_DENY,
              "/32 exact");
  expect_rule(with_addresses(key, ipv4(10, 7, 6, 6), 0), 299, STATUS_HIT, "/32 minus 1");
  expect_rule(with_addresses(key, ipv4(10, 7, 6, 8), 0), 299, STATUS_HIT, "/32 plus 1");
  expect_rule(with_addresses(key, ipv4(10, 7, 7, 127), 0), 207, STATUS_DENY,
              "/25 top, prefix bits beyond the length ignored");
  expect_rule(with_addresses(key, ipv4(10, 7, 7, 128), 0), 299, STATUS_HIT, "/25 plus 1");

  step("IPv6 rules at /128, /65 and /1");
  key = random_key(vrf, FAMILY_IPV6, 0);
  expect_rule(with_addresses(key, {32'h2001_0db8, 96'd5}, 0), 210, STATUS_DENY, "/128 exact");
  expect_rule(with_addresses(key, {32'h2001_0db8, 96'd4}, 0), -1, STATUS_MISS, "/128 minus 1");
  expect_rule(with_addresses(key, {32'h2001_0db8, 32'h1, 1'b0, 63'h7FFF_FFFF_FFFF_FFFF}, 0), 211,
              STATUS_DENY, "/65 top");
  expect_rule(with_addresses(key, {32'h2001_0db8, 32'h1, 1'b1, 63'd0}, 0), -1, STATUS_MISS,
              "/65 plus 1");
  expect_rule(with_addresses(key, 0, {1'b1, 127'd3}), 212, STATUS_DENY, "source /1");
  expect_rule(with_addresses(key, 0, {1'b0, 127'd3}), -1, STATUS_MISS, "source outside /1");

  step("random keys against every rule");
  for (int i = 0; i < 2000; i++) begin
    key = acl_key(rules[200+random.below(8)]);
    if (random.percent(30)) key = with_ports(key, random.below(65536), random.below(65536));
    if (random.percent(30)) key = with_fields(key, 8'(random.next()), 6'(random.next()), 3'(i));
    keys[i%2].queue.push_back(key);
    if (i % 256 == 255) wait_keys();
  end
  wait_keys();
endtask

// Tuple command, insert fields against the tuple, and framing
task automatic test_acl_tuple();
  logic [15:0] tag;
  acl_rule_t rule;
  beat_t head;
  step("tuples of empty tables");
  for (int t = 0; t < ACL_TABLES; t++)
    void'(acl_set_tuple(t, make_tuple(1'(t >= 16), t % 8 * 4, t % 5 * 8, t[0], t[1], t[2])));
  wait_commands();
  for (int t = 0; t < ACL_TABLES; t++) check_register(12'(REG_ACL_TUPLE + 4 * t));

  step("lengths beyond the family");
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 33, 0));
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "IPv4 source length 33");
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 33));
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "IPv4 destination length 33");
  tag = acl_set_tuple(20, make_tuple(FAMILY_IPV6, 129, 0));
  wait_commands();
  check_code(tag, CODE_BAD_FIELD, "IPv6 source length 129");
  tag = acl_set_tuple(20, make_tuple(FAMILY_IPV6, 128, 128));
  wait_commands();
  check_code(tag, CODE_NONE, "IPv6 lengths 128");
  check_register(REG_ACL_TUPLE + 8);
  check_register(REG_ACL_TUPLE + 80);
  check_register(REG_ERR_LOG);

  step("a table holding only a staged insert is busy");
  void'(acl_set_tuple(2, make_tuple(FAMILY_IPV4, 8, 16, 1, 0, 0)));
  rule = make_rule(2, 300, 1, ACTION_DENY, 8, FAMILY_IPV4, ipv4(10, 8, 0, 0), 16);
  rule.source = ipv4(10, 0, 0, 0);
  rule.source_length = 8;
  rule.protocol_any = 0;
  rule.protocol = 6;
  void'(acl_insert(rule));
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_TABLE_BUSY, "tuple of a table with a staged insert");
  check_register(REG_ACL_TUPLE + 8);
  void'(acl_discard());
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 8, 16, 1, 0, 0));
  wait_commands();
  check_code(tag, CODE_NONE, "tuple after the discard");

  step("live rules and staged deletes keep the table busy");
  void'(acl_insert(rule));
  void'(acl_commit());
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_TABLE_BUSY, "tuple of a table with a live rule");
  void'(acl_delete(300));
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 0, 0));
  wait_commands();
  check_code(tag, CODE_TABLE_BUSY, "tuple of a table with a staged delete");
  void'(acl_commit());
  tag = acl_set_tuple(2, make_tuple(FAMILY_IPV4, 8, 16, 1, 0, 0));
  wait_commands();
  check_code(tag, CODE_NONE, "tuple after the delete is committed");

  step("rules that do not fit the tuple");
  rule.id = 301;
  begin
    acl_rule_t bad;
    bad = rule;
    bad.family = FAMILY_IPV6;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "family other than the tuple's");
    bad = rule;
    bad.source_length = 7;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "source shorter than the tuple's");
    bad = rule;
    bad.destination_length = 15;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "destination shorter than the tuple's");
    bad = rule;
    bad.protocol_any = 1;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "any protocol in a protocol-exact tuple");
    bad = rule;
    bad.table_index = 3;
    bad.source_length = 12;
    bad.destination_length = 24;
    bad.source_port_high = 5;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "source port range in a source-port-exact tuple");
    bad = rule;
    bad.source_length = 9;
    bad.destination_length = 32;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_NONE, "longer prefixes than the tuple's");
  end

  step("fields out of range");
  void'(acl_discard());
  begin
    acl_rule_t bad;
    bad = make_rule(0, 302, 1, ACTION_PERMIT, 8, FAMILY_IPV4, 0, 0);
    void'(acl_set_tuple(0, make_tuple(FAMILY_IPV4, 0, 0)));
    bad.id = 16'd32768;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "identifier 32768");
    bad = make_rule(0, 302, 1, ACTION_PERMIT, 8, FAMILY_IPV4, 0, 33);
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "IPv4 destination length 33");
    bad = make_rule(0, 302, 1, ACTION_PERMIT, 8, FAMILY_IPV4, 0, 0);
    bad.destination_port_low = 11;
    bad.destination_port_high = 10;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "destination port low above high");
    bad = make_rule(0, 302, 1, ACTION_REDIRECT, 8, FAMILY_IPV4, 0, 0);
    bad.target = group_target(4096);
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "redirect to group 4096");
    bad.action = ACTION_PERMIT;
    tag = acl_insert(bad);
    wait_commands();
    check_code(tag, CODE_NONE, "target ignored unless the action is redirect");
    tag = counter_read(32768);
    wait_commands();
    check_code(tag, CODE_BAD_FIELD, "counter read of identifier 32768");
  end

  step("framing of ACL commands");
  head = '0;
  void'(raw_command(OP_ACL_INSERT, 3, head));
  void'(raw_command(OP_ACL_INSERT, 5, head));
  void'(raw_command(OP_ACL_COMMIT, 2, head));
  void'(raw_command(OP_ACL_TUPLE, 2, head));
  void'(raw_command(OP_COUNTER_READ, 3, head));
  void'(raw_command(8'h35, 1, head));
  void'(raw_command(8'h41, 1, head));
  wait_commands();
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);
  check_acl_state(0, 1, 1, "after the field and frame errors");
endtask

// Rules that share one hashed key: displacement into the stash and the per-key limit
task automatic test_acl_stash();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  acl_rule_t extra;
  logic [15:0] tag;
  logic [15:0] tags[$];
  vrf = 9;
  void'(write_hop(1, 64'hD001));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 9, 0, 0), hop_target(1)));
  void'(acl_set_tuple(4, make_tuple(FAMILY_IPV4, 0, 24)));
  wait_commands();
  for (int k = 0; k < 25; k++)
    rules.push_back(make_rule(4, 400 + k, 1 + k, k % 2 ? ACTION_DENY : ACTION_REMARK, vrf,
                              FAMILY_IPV4, ipv4(10, 9, 9, k), 32));
  start_acl_feeder(rules);

  step("eight rules fill the two buckets of their key");
  for (int k = 0; k < 8; k++) void'(acl_insert(rules[k]));
  void'(acl_commit());
  wait_commands();
  stop_feeder();
  for (int k = 0; k < 8; k++)
    expect_rule(acl_key(rules[k]), 400 + k, k % 2 ? STATUS_DENY : STATUS_HIT, "bucket rule");

  step("the ninth rule moves rules until the path ends in the stash");
  start_feeder();
  tag = acl_insert(rules[8]);
  void'(acl_commit());
  wait_commands();
  check_code(tag, CODE_NONE, "ninth rule of one key");
  stop_feeder();
  for (int k = 0; k < 9; k++)
    expect_rule(acl_key(rules[k]), 400 + k, k % 2 ? STATUS_DENY : STATUS_HIT, "after the moves");

  step("rules 10 to 24 of the key go to the stash");
  start_feeder();
  for (int k = 9; k < 24; k++) tags.push_back(acl_insert(rules[k]));
  void'(acl_commit());
  wait_commands();
  stop_feeder();
  foreach (tags[i]) check_code(tags[i], CODE_NONE, $sformatf("rule %0d of one key", i + 10));
  for (int k = 0; k < 24; k++)
    expect_rule(acl_key(rules[k]), 400 + k, k % 2 ? STATUS_DENY : STATUS_HIT, "24 rules of a key");
  check_acl_state(1, 0, 24, "24 rules of one key");

  step("the 25th rule of the key is refused and changes nothing");
  tag = acl_insert(rules[24]);
  wait_commands();
  check_code(tag, CODE_TABLE_FULL, "25th rule of one key");
  check_acl_state(1, 0, 24, "after table full");
  tag = acl_commit();
  wait_commands();
  check_no_change(tag, 1, "commit after table full");
  expect_rule(acl_key(rules[24]), -1, STATUS_HIT, "refused rule is absent");
  for (int k = 0; k < 24; k++)
    expect_rule(acl_key(rules[k]), 400 + k, k % 2 ? STATUS_DENY : STATUS_HIT, "after table full");

  step("a rule of another key still fits the table");
  extra = make_rule(4, 430, 1, ACTION_DENY, vrf, FAMILY_IPV4, ipv4(10, 9, 10, 1), 32);
  tag = acl_insert(extra);
  void'(acl_commit());
  wait_commands();
  model.check(model.code_of_tag[tag] inside {CODE_NONE, CODE_TABLE_FULL},
              "insert of another key completes with success or table full");
  expect_rule(acl_key(extra), model.code_of_tag[tag] == CODE_NONE ? 430 : -1,
              model.code_of_tag[tag] == CODE_NONE ? STATUS_DENY : STATUS_HIT, "other key");

  step("a committed delete frees a slot of the key");
  void'(acl_delete(400));
  void'(acl_commit());
  tag = acl_insert(rules[24]);
  void'(acl_commit());
  wait_commands();
  check_code(tag, CODE_NONE, "25th rule after a delete");
  expect_rule(acl_key(rules[24]), 424, STATUS_HIT, "25th rule live");
  expect_rule(acl_key(rules[0]), -1, STATUS_HIT, "deleted rule gone");
endtask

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
  model.check(model.code_of_tag[tag] inside {CODE_BAD_FIELD, CODE_NOT_FOUND},
              "delete of identifier 40000 completes with bad field or not found");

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

// Reset with ACL traffic in flight, then accesses in the first cycle after reset
task automatic test_acl_reset();
  logic [9:0] vrf;
  acl_rule_t rules[$];
  logic [31:0] value;
  logic [1:0] resp;
  longint released;
  vrf = 16;
  for (int round = 0; round < 2; round++) begin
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
    stop_feeder();

    step("reset with keys, rule commands and results in flight");
    @(negedge clk);
    rst = 1;
    monitor_enable = 0;
    keys[0].flush();
    keys[1].flush();
    commands.flush();
    installed.delete();
    repeat (3 + random.below(5)) @(negedge clk);
    keys[0].queue.push_back(acl_key(rules[10]));
    keys[1].queue.push_back(acl_key(rules[11]));
    void'(commands.acl_insert(rules[12]));
    @(negedge clk);
    model.reset();
    plan.reset();
    for (int i = 0; i < 4; i++) void'(plan.command_beat(commands.beats[i], i == 3, 0));
    plan.outstanding.delete();
    plan.history.delete();
    for (int lane = 0; lane < 2; lane++) begin
      accept_cycle[lane].delete();
      accept_family[lane].delete();
      present_cycle[lane] = -1;
      last_fire[lane] = -1000;
    end
    monitor_enable = 1;
    results[0].set_backpressure(100, 0, 0);

    // Offer the register read in the first cycle after reset
    rst = 0;
    released = cycle;
    registers.vif.araddr = REG_ACL_STATE;
    registers.vif.arvalid = 1;
    do @(negedge clk); while (!registers.vif.ar_fire);
    registers.vif.arvalid = 0;
    registers.vif.rready  = 1;
    do @(negedge clk); while (!registers.vif.r_fire);
    registers.vif.rready = 0;
    model.check(registers.vif.rdata_q == 0 && registers.vif.rresp_q == RESP_OKAY, $sformatf(
                "ACL_STATE read in the first cycle after reset: seen %08h resp %0d",
                registers.vif.rdata_q,
                registers.vif.rresp_q
                ));
    model.check(cycle - released < 64, $sformatf(
                "register answered %0d cycles after reset", cycle - released));
    registers.read(REG_STATUS, value, resp);
    model.check(!value[0] && resp == RESP_OKAY, $sformatf(
                "STATUS during initialization: seen %08h resp %0d", value, resp));
    model.check(keys[0].busy() && keys[1].busy() && commands.busy(),
                "key and rule insert held during initialization");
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
