// Port-rule tests of the route build

// A group whose bucket b holds next hop first + b
task automatic spread_group(logic [11:0] group, int unsigned first);
  for (int bucket = 0; bucket < BUCKET_COUNT; bucket++)
    void'(write_bucket(group, 7'(bucket), 16'(first + bucket)));
  wait_commands();
  model.check(model.member_count[group] == BUCKET_COUNT, $sformatf(
              "stimulus: group %0d has %0d members, expected one per bucket",
              group,
              model.member_count[group]
              ));
endtask

// Wait until EPOCH shows no limbo entry, so that the occupancy registers settle
task automatic limbo_empty();
  logic [31:0] value;
  logic [1:0] resp;
  longint start;
  start = cycle;
  do begin
    repeat (20) @(negedge clk);
    registers.read(REG_EPOCH, value, resp);
  end while (value[31:16] != 0 && cycle - start < 100000);
  model.check(value[31:16] == 0, "limbo not empty after 100000 cycles");
  repeat (40) @(negedge clk);
endtask

// Hash seed and rotation writes while keys run on both lanes
task automatic test_hash_change();
  localparam logic [9:0] HASH_VRF = 41;
  localparam logic [11:0] HASH_GROUP = 31;
  localparam int unsigned HASH_HOP = 600;
  logic [11:0] address[8] = '{
      REG_HASH_SEED,
      REG_HASH_ROTATE,
      REG_HASH_SEED,
      REG_HASH_ROTATE,
      REG_HASH_SEED,
      REG_HASH_ROTATE,
      REG_HASH_SEED,
      REG_HASH_SEED
  };
  logic [31:0] value[8] = '{
      32'hDEAD_BEEF,
      32'd7,
      32'h1234_5678,
      32'd31,
      32'hFFFF_0000,
      32'd0,
      32'h0000_0000,
      32'hA5A5_A5A5
  };
  logic [3:0] strobe[8] = '{4'hF, 4'h1, 4'hF, 4'h1, 4'b0101, 4'h1, 4'hF, 4'b1100};
  logic [31:0] seeds[$];
  logic [4:0] rotates[$];
  int unsigned strict_results;
  int unsigned window_results;
  int unsigned telling;
  port_hops(HASH_HOP, BUCKET_COUNT);
  spread_group(HASH_GROUP, HASH_HOP);
  void'(add_route(HASH_VRF, FAMILY_IPV4, 8, ipv4(60, 0, 0, 0), group_target(32'(HASH_GROUP))));
  wait_commands();

  // Hash register states, as the specification's register rules give them
  seeds.push_back(model.hash_seed);
  rotates.push_back(model.hash_rotate);
  foreach (address[i]) begin
    logic [31:0] seed;
    logic [4:0] rotate;
    seed = seeds[i];
    rotate = rotates[i];
    if (address[i] == REG_HASH_SEED) begin
      for (int b = 0; b < 4; b++) if (strobe[i][b]) seed[8*b+:8] = value[i][8*b+:8];
    end else if (strobe[i][0]) rotate = value[i][4:0];
    seeds.push_back(seed);
    rotates.push_back(rotate);
  end

  watch_start();
  feeder_focus = '{'{HASH_VRF, FAMILY_IPV4, 8, ipv4(60, 0, 0, 0)}};
  feeder_focus_percent = 100;
  feeder_depth = 16;
  start_feeder();
  repeat (200) @(negedge clk);
  foreach (address[i]) begin
    string name;
    if (address[i] == REG_HASH_SEED) name = "HASH_SEED";
    else name = "HASH_ROTATE";
    write_register(address[i], value[i], strobe[i]);
    step($sformatf("write %08h with strobes %b to %s while keys run", value[i], strobe[i], name));
    repeat (40 + random.below(200)) @(negedge clk);
  end
  check_register(REG_HASH_SEED);
  check_register(REG_HASH_ROTATE);
  stop_feeder();
  watch_stop();
  feeder_focus.delete();
  feeder_focus_percent = 70;
  feeder_depth = 8;
  model.check(watched_writes.size() == 8, $sformatf(
              "%0d register writes watched, %0d sent", watched_writes.size(), 8));

  // Every bucket is its own next hop, so the next hop shows the bucket
  strict_results = 0;
  window_results = 0;
  telling = 0;
  for (int lane = 0; lane < 2; lane++) begin
    foreach (watched_results[lane][i]) begin
      key_data_t key;
      longint accepted;
      int unsigned state;
      bit either;
      result_fields_t seen;
      result_fields_t answer[2];
      key = watched_keys[lane][i].key;
      accepted = watched_keys[lane][i].cycle;
      seen = watched_results[lane][i].data;
      state = 0;
      foreach (watched_writes[w]) if (watched_writes[w].answered < accepted) state = w + 1;

      // A key taken from two cycles before the write to its response may use either value
      either = state < watched_writes.size() && accepted >= watched_writes[state].taken - 2;
      for (int s = 0; s < 2; s++) begin
        int unsigned choice;
        logic [6:0] bucket;
        choice = (state + s < seeds.size()) ? state + s : state;
        bucket = flow_bucket(key, seeds[choice], rotates[choice]);
        answer[s] = route_result(key, 1, 8, 1, HASH_GROUP, 16'(HASH_HOP + 32'(bucket)),
                                 port_hop_data(HASH_HOP + 32'(bucket)));
      end
      if (either) window_results++;
      else begin
        strict_results++;
        if (state != 0 && flow_bucket(key, seeds[state], rotates[state]) !=
            flow_bucket(key, seeds[state-1], rotates[state-1]))
          telling++;
      end
      model.check(seen == answer[0] || (either && seen == answer[1]), $sformatf(
                  "lane %0d key %s accepted %0d after %0d hash writes: expected %s%s, seen %s",
                  lane,
                  key_text(key),
                  accepted,
                  state,
                  result_text(answer[0]),
                  either ? {" or ", result_text(answer[1])} : "",
                  result_text(seen)
                  ));
    end
  end
  step($sformatf("%0d results outside the write windows (%0d of them tell the new value from the old), %0d inside",
                 strict_results, telling, window_results));
  model.check(telling > 500, $sformatf(
              "only %0d results after a write tell the new hash value from the old", telling));
  write_register(REG_HASH_SEED, 32'h0);
  write_register(REG_HASH_ROTATE, 32'h0);
endtask

// IPv4 keys with nonzero upper address bits
// Lookups use destination bits 31:0 only, and the flow hash takes both
// addresses with every bit as presented.
typedef struct {
  logic [9:0]  vrf;
  int unsigned length;
  logic [31:0] prefix;
  bit          ecmp;
  int unsigned index;
} upper_route_t;

task automatic test_ipv4_upper();
  localparam logic [9:0] UPPER_VRF = 42;
  localparam logic [9:0] BARE_VRF = 43;
  localparam logic [11:0] UPPER_GROUP = 32;
  localparam int unsigned UPPER_HOP = 800;
  upper_route_t routes[$] = '{
      '{UPPER_VRF, 0, 32'h0000_0000, 0, 12},
      '{UPPER_VRF, 8, 32'h4600_0000, 1, 32'(UPPER_GROUP)},
      '{UPPER_VRF, 24, 32'h4601_0200, 0, 10},
      '{UPPER_VRF, 32, 32'h4601_0203, 0, 11},
      '{BARE_VRF, 16, 32'h4700_0000, 0, 13}
  };
  logic [31:0] targets[$] = '{32'h4601_0203, 32'h4601_0277, 32'h4642_4242, 32'h0909_0909,
                              32'h4700_1234, 32'h4800_0001};
  int unsigned telling[3];
  int unsigned checked;
  port_hops(10, 4);
  port_hops(UPPER_HOP, BUCKET_COUNT);
  spread_group(UPPER_GROUP, UPPER_HOP);
  foreach (routes[i])
    void'(add_route(routes[i].vrf, FAMILY_IPV4, routes[i].length, {96'd0, routes[i].prefix},
                    routes[i].ecmp ? group_target(routes[i].index) : hop_target(routes[i].index)));
  wait_commands();
  write_register(REG_HASH_SEED, 32'h5A5A_0F0F);
  write_register(REG_HASH_ROTATE, 32'd3);

  for (int pass = 0; pass < 2; pass++) begin
    step(pass == 0 ? "directed addresses with random upper bits" :
                     "keys through the group whose hash changes with the upper bits");
    watch_start();
    for (int i = 0; i < 600; i++) begin
      logic [127:0] destination;
      logic [127:0] source;
      int unsigned kind;
      key_data_t key;
      kind = i % 3;
      if (pass == 0) destination = {96'(random.wide()), targets[(i / 3) % targets.size()]};
      else destination = {96'(random.wide()), 8'h46, 24'(random.next())};
      source = {96'(random.wide()), random.next()};
      if (kind == 1) destination[127:32] = '0;
      if (kind == 2) source[127:32] = '0;
      if (destination[127:32] == 0 && source[127:32] == 0) destination[100] = 1;
      key = make_key((pass == 0 && (i / 3) % targets.size() >= 4) ? BARE_VRF : UPPER_VRF,
                     FAMILY_IPV4, destination, source, 16'(random.next()), 16'(random.next()),
                     8'(random.next()), 3'(random.next()));

      // Keep the group keys whose bucket the upper bits move
      if (pass == 1) begin
        key_data_t bare;
        key_fields_t fields;
        fields = key_fields(key);
        fields.destination[127:32] = '0;
        fields.source[127:32] = '0;
        bare = key_data_t'({68'd0, fields});
        if (flow_bucket(key, model.hash_seed, model.hash_rotate) ==
            flow_bucket(bare, model.hash_seed, model.hash_rotate))
          continue;
        telling[kind]++;
      end
      keys[i%2].queue.push_back(key);
    end
    watch_stop();

    // Expected from the route list above, longest first
    for (int lane = 0; lane < 2; lane++) begin
      foreach (watched_results[lane][i]) begin
        key_data_t key;
        key_fields_t fields;
        result_fields_t answer;
        int best;
        key = watched_keys[lane][i].key;
        fields = key_fields(key);
        best = -1;
        foreach (routes[r])
        if (routes[r].vrf == fields.vrf &&
            mask_prefix({96'd0, fields.destination[31:0]}, FAMILY_IPV4, routes[r].length) ==
            {96'd0, routes[r].prefix} && (best < 0 || routes[r].length > routes[best].length))
          best = r;
        if (best < 0) answer = route_result(key, 0, 0, 0, 0, 0, 0);
        else if (routes[best].ecmp) begin
          logic [6:0] bucket;
          bucket = flow_bucket(key, model.hash_seed, model.hash_rotate);
          answer = route_result(key, 1, routes[best].length, 1, 12'(routes[best].index),
                                16'(UPPER_HOP + 32'(bucket)), port_hop_data(UPPER_HOP + 32'(bucket)));
        end else
          answer = route_result(key, 1, routes[best].length, 0, 0, 16'(routes[best].index),
                                port_hop_data(routes[best].index));
        checked++;
        model.check(watched_results[lane][i].data == answer, $sformatf(
                    "lane %0d key %s with upper bits %h and %h: expected %s, seen %s",
                    lane,
                    key_text(key),
                    fields.destination[127:32],
                    fields.source[127:32],
                    result_text(answer),
                    result_text(watched_results[lane][i].data)
                    ));
      end
    end
  end
  step($sformatf("%0d results checked, %0d, %0d and %0d group keys moved by upper bits of both, the source and the destination",
                 checked, telling[0], telling[1], telling[2]));
  model.check(telling[0] > 50 && telling[1] > 50 && telling[2] > 50,
              "too few group keys whose bucket the upper address bits move");
  write_register(REG_HASH_SEED, 32'h0);
  write_register(REG_HASH_ROTATE, 32'h0);
endtask

// Key ready against key valid, with the result queue full
// The port checker compares key ready before and after each falling edge on
// which only a key valid moved. Here a lane with a paused result port gets
// single result slots while its keys come at a low rate, so that valid rises
// and falls while ready is low.
task automatic test_ready_valid();
  for (int lane = 0; lane < 2; lane++) begin
    int unsigned checks_before;
    int unsigned low_before;
    checks_before = dut.chk.ready_checks[lane];
    low_before = dut.chk.ready_low_checks[lane];
    step($sformatf("lane %0d: result port paused, keys at 30 percent", lane));
    keys[lane].set_rate(30, 0, 0);
    results[lane].paused = 1;
    for (int i = 0; i < 600; i++) keys[lane].queue.push_back(any_key());
    while (keys[lane].vif.tready) @(negedge clk);
    repeat (50) @(negedge clk);

    // Free one result slot at a time
    for (int pulse = 0; pulse < 150; pulse++) begin
      results[lane].paused = 0;
      repeat (2) @(negedge clk);
      results[lane].paused = 1;
      repeat (5 + random.below(20)) @(negedge clk);
    end
    results[lane].paused = 0;
    wait_keys();
    keys[lane].set_rate(100, 0, 0);
    step($sformatf("lane %0d: %0d ready checks, %0d with ready low", lane,
                   dut.chk.ready_checks[lane] - checks_before, dut.chk.ready_low_checks[lane] - low_before));
    model.check(dut.chk.ready_low_checks[lane] - low_before >= 50, $sformatf(
                "lane %0d: only %0d ready checks with ready low",
                lane,
                dut.chk.ready_low_checks[lane] - low_before
                ));
  end
endtask

// Initialization time after every reset
typedef struct {
  longint released;
  longint ready[3];
} init_record_t;

init_record_t init_records[$];
bit init_in_reset = 1;

always @(posedge clk) begin
  if (rst) init_in_reset = 1;
  else begin
    if (init_in_reset) begin
      init_in_reset = 0;
      init_records.push_back('{cycle, '{-1, -1, -1}});
    end
    for (int p = 0; p < 3; p++) begin
      logic ready;
      ready = p == 0 ? key_if[0].tready : p == 1 ? key_if[1].tready : command_if.tready;
      if (ready === 1'b1 && init_records[init_records.size()-1].ready[p] < 0)
        init_records[init_records.size()-1].ready[p] = cycle;
    end
  end
end

function automatic void check_init_record(int index, string what);
  string port[3] = '{"key0_tready", "key1_tready", "cmd_tready"};
  init_record_t record;
  record = init_records[index];
  for (int p = 0; p < 3; p++) begin
    longint taken;
    taken = record.ready[p] - record.released;
    step($sformatf("%s: %s first high %0d cycles after reset ends (4104 expected, 6500 at most)",
                   what, port[p], taken));
    model.check(record.ready[p] >= 0 && taken <= 6500, $sformatf(
                "%s: %s high %0d cycles after reset ends, beyond 6500", what, port[p], taken));
  end
endfunction

task automatic test_init_time();
  logic [31:0] value;
  longint first_time;
  check_init_record(0, "first reset");
  first_time = init_records[0].ready[0] - init_records[0].released;

  for (int round = 0; round < 2; round++) begin
    longint due;
    int index;
    step($sformatf("traffic ahead of reset %0d", round));
    void'(write_hop(1, 64'h1234));
    void'(add_route(2, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
    results[1].set_backpressure(70, 5, 100);
    start_feeder();

    // Keep route adds queued until reset
    repeat (300 + random.below(2000)) begin
      if (commands.beats.size() < 4)
        void'(add_route(2, FAMILY_IPV4, 24, ipv4(10, random.below(4), random.below(256), 0),
                        hop_target(1)));
      @(negedge clk);
    end
    model.check(key_if[0].tvalid && command_if.tvalid,
                "keys and commands offered when reset rises");

    // Raise reset with keys and commands offered
    @(negedge clk);
    rst = 1;
    feeder_on = 0;
    monitor_enable = 0;
    keys[0].flush();
    keys[1].flush();
    commands.flush();
    installed.delete();
    repeat (2 + random.below(6)) @(negedge clk);
    keys[0].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, 1, 1)));
    keys[1].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, 2, 1)));
    void'(commands.route_add(2, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
    @(negedge clk);
    model.reset();
    plan.reset();
    void'(plan.command_beat(commands.beats[0], 0, 0));
    void'(plan.command_beat(commands.beats[1], 1, 0));
    plan.outstanding.delete();
    plan.history.delete();
    for (int lane = 0; lane < 2; lane++) begin
      accept_cycle[lane].delete();
      accept_family[lane].delete();
      present_cycle[lane] = -1;
      last_fire[lane] = -1000;
    end
    monitor_enable = 1;
    results[1].set_backpressure(100, 0, 0);
    rst = 0;
    index = init_records.size();

    // Offer a STATUS read in the cycle in which the first reset's initialization ended
    due = cycle + first_time;
    while (cycle < due) @(negedge clk);
    registers.vif.araddr = REG_STATUS;
    registers.vif.arvalid = 1;
    do @(negedge clk); while (!registers.vif.ar_fire);
    registers.vif.arvalid = 0;
    registers.vif.rready  = 1;
    do @(negedge clk); while (!registers.vif.r_fire);
    registers.vif.rready = 0;
    value = registers.vif.rdata_q;
    wait_commands();
    wait_keys();
    installed.push_back('{2, 0, 8, ipv4(10, 0, 0, 0)});
    check_init_record(index, $sformatf("reset %0d in traffic", round));
    model.check(init_records[index].ready[0] == due && init_records[index].ready[1] == due, $sformatf(
                "reset %0d: keys taken in cycles %0d and %0d, the first reset's time gives %0d",
                round,
                init_records[index].ready[0],
                init_records[index].ready[1],
                due
                ));
    step($sformatf("STATUS read offered in cycle %0d reads %08h", due, value));
    model.check((value & STATUS_READY_VALUE) == STATUS_READY_VALUE && registers.vif.rresp_q == RESP_OKAY,
                $sformatf("STATUS read in the first cycle after initialization: seen %08h resp %0d",
                          value, registers.vif.rresp_q));
    for (int i = 0; i < 50; i++) begin
      keys[0].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, i, 1)));
      keys[1].queue.push_back(any_key());
    end
    wait_keys();
    check_register(REG_LOOKUPS0);
    check_register(REG_COMMANDS);
  end
endtask

// ACL, tuple and counter commands in the route build
task automatic test_unsupported();
  logic [11:0] watched[$];
  logic [31:0] kept[$];
  logic [31:0] now[$];
  logic [7:0] odd_opcode[8] = '{
      OP_ACL_INSERT,
      OP_ACL_INSERT,
      OP_ACL_INSERT,
      OP_ACL_DELETE,
      OP_ACL_COMMIT,
      OP_ACL_DISCARD,
      OP_ACL_TUPLE,
      OP_COUNTER_READ
  };
  int unsigned odd_beats[8] = '{1, 2, 5, 3, 4, 2, 2, 4};
  acl_rule_t rule;
  int unsigned errors_before;
  logic [1:0] resp;
  port_hops(1, 8);
  void'(add_route(5, FAMILY_IPV4, 16, ipv4(10, 5, 0, 0), hop_target(1)));
  void'(add_route(5, FAMILY_IPV4, 24, ipv4(10, 5, 7, 0), hop_target(2)));
  void'(add_route(5, FAMILY_IPV6, 48, {48'h2001_0db8_0005, 80'd0}, hop_target(3)));
  void'(member_command(OP_MEMBER_ADD, 9, 4));
  void'(member_command(OP_MEMBER_ADD, 9, 5));
  void'(add_route(5, FAMILY_IPV4, 8, ipv4(30, 0, 0, 0), group_target(9)));
  wait_commands();

  // Registers that the commands must leave alone
  watched = '{REG_STATUS, REG_HASH_SEED, REG_HASH_ROTATE, REG_IRQ_ENABLE, REG_ACL_STATE};
  for (int t = 0; t < ACL_TABLES; t++) watched.push_back(REG_ACL_TUPLE + 12'(4 * t));
  for (int level = 0; level < 16; level++) begin
    watched.push_back(REG_NODE_USED + 12'(8 * level));
    watched.push_back(REG_NODE_USED + 12'(8 * level + 4));
    watched.push_back(12'h180 + 12'(4 * level));
  end
  limbo_empty();
  foreach (watched[i]) begin
    logic [31:0] value;
    registers.read(watched[i], value, resp);
    kept.push_back(value);
  end
  errors_before = model.err_count;
  feeder_focus = '{
      '{5, FAMILY_IPV4, 16, ipv4(10, 5, 0, 0)},
      '{5, FAMILY_IPV4, 24, ipv4(10, 5, 7, 0)},
      '{5, FAMILY_IPV6, 48, {48'h2001_0db8_0005, 80'd0}},
      '{5, FAMILY_IPV4, 8, ipv4(30, 0, 0, 0)}
  };
  start_feeder();

  step("every ACL and counter opcode with its own beat count");
  rule = acl_rule_any(0, 7, 5, FAMILY_IPV4);
  rule.action = ACTION_DENY;
  rule.rank = 16'hFFFF;
  begin
    int unsigned first_beat;
    first_beat = commands.beats.size();
    void'(commands.acl_insert(rule));
    feed_plan(first_beat);
  end
  void'(raw_command(OP_ACL_COMMIT, 1));
  void'(raw_command(OP_ACL_DELETE, 1, {72'd0, 16'd7, 40'd0}));
  void'(raw_command(OP_ACL_DISCARD, 1));
  void'(raw_command(OP_ACL_TUPLE, 1, {68'd0, 20'h7_2018, 3'd0, 5'd3, 32'd0}));
  void'(raw_command(OP_COUNTER_READ, 1, {72'd0, 16'd7, 40'd0}));
  wait_commands();

  // Send one at a time, so that a command left without completion is named
  step("the same opcodes with other beat counts");
  foreach (odd_opcode[i]) begin
    logic [15:0] tag;
    tag = raw_command(odd_opcode[i], odd_beats[i]);
    wait_commands(20000);
    model.check(model.code_of_tag.exists(tag), $sformatf(
                "opcode %02h in %0d beats, tag %0h: no completion after 20000 cycles, %0d beats not taken, cmd_tready %b",
                odd_opcode[i],
                odd_beats[i],
                tag,
                commands.beats.size(),
                command_if.tready
                ));

    // Drop a command whose completion never matched, so that later waits end
    if (!model.code_of_tag.exists(tag) && model.outstanding.size() != 0) begin
      step($sformatf("dropping %0d open commands from the model", model.outstanding.size()));
      model.outstanding.delete();
    end
  end
  foreach (model.code_of_tag[tag])
  if (model.code_of_tag[tag] != CODE_NONE)
    model.check(model.code_of_tag[tag] == CODE_UNSUPPORTED, $sformatf(
                "tag %0h completed with code %0d, expected unsupported", tag, model.code_of_tag[tag]));
  model.check(model.err_count == errors_before + 14, $sformatf(
              "%0d error completions, expected 14", model.err_count - errors_before));
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);
  check_register(REG_IRQ_STATUS);
  check_register(REG_COMMANDS);
  stop_feeder();
  probe_installed();

  step("registers as before");
  limbo_empty();
  foreach (watched[i]) begin
    logic [31:0] value;
    registers.read(watched[i], value, resp);
    now.push_back(value);
    model.check(value == kept[i] && resp == RESP_OKAY, $sformatf(
                "register %03h: %08h before the commands, %08h after, resp %0d",
                watched[i],
                kept[i],
                value,
                resp
                ));
  end

  step("route commands after them");
  start_feeder();
  void'(add_route(5, FAMILY_IPV4, 24, ipv4(10, 5, 8, 0), hop_target(6)));
  void'(delete_route(5, FAMILY_IPV4, 24, ipv4(10, 5, 7, 0)));
  void'(member_command(OP_MEMBER_ADD, 9, 7));
  wait_commands();
  stop_feeder();
  foreach (model.code_of_tag[tag])
  if (tag >= commands.next_tag - 2)
    model.check(model.code_of_tag[tag] == CODE_NONE, $sformatf(
                "route command tag %0h after the ACL commands completed with code %0d",
                tag,
                model.code_of_tag[tag]
                ));
  probe_installed();
  feeder_focus.delete();
endtask

`GR_TEST("hash_change", test_hash_change())
`GR_TEST("ipv4_upper", test_ipv4_upper())
`GR_TEST("ready_valid", test_ready_valid())
`GR_TEST("init_time", test_init_time())
`GR_TEST("unsupported", test_unsupported())
