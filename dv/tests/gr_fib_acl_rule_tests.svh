// ACL helpers and rule tests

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
