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
    step($sformatf("%s: %s first high in cycle %0d after rst fell (%0d expected, 6500 at most)",
                   what, port[p], taken, INIT_OPEN[p] + gr_pkg::RESET_STAGES));
    model.check(record.ready[p] >= 0 && taken <= 6500, $sformatf(
                "%s: %s high %0d cycles after rst fell, beyond 6500", what, port[p], taken));
    model.check(record.ready[p] >= 0 && taken == INIT_OPEN[p] + gr_pkg::RESET_STAGES, $sformatf(
                "%s: %s first high in cycle %0d after rst fell, expected %0d",
                what,
                port[p],
                taken,
                INIT_OPEN[p] + gr_pkg::RESET_STAGES
                ));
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
    raise_reset();
    feeder_on = 0;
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
    clear_lanes();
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

// Routes and deletes of the field-limit test
typedef struct {
  logic [9:0]   vrf;
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
  target_t      target;
} limit_route_t;

typedef struct {
  logic [9:0]   vrf;
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
  target_t      covering;
  int unsigned  covering_length;
} limit_delete_t;

// Send one command from its own beats, with the tag placed in beat 0
function automatic logic [15:0] beats_command(beat_t beats[$]);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.tag();
  beats[0][23:8] = tag;
  foreach (beats[i]) commands.push(beats[i], i == beats.size() - 1);
  feed_plan(first_beat);
  return tag;
endfunction

// Check the completion code of one tag
function automatic void expect_completion(logic [15:0] tag, logic [7:0] code, bit no_change,
                                          string what);
  model.check(model.code_of_tag.exists(tag) && model.code_of_tag[tag] == code &&
                  model.no_change_of_tag[tag] == no_change, $sformatf(
              "%s: tag %0h expected code %0d no-change %0d, seen %s",
              what,
              tag,
              code,
              no_change,
              model.code_of_tag.exists(
                  tag
              ) ? $sformatf(
                  "code %0d no-change %0d", model.code_of_tag[tag], model.no_change_of_tag[tag]
              ) : "no completion"
              ));
endfunction

// Look up one key on lane 0 and compare every result field
task automatic expect_lookup(key_data_t key, result_fields_t expected, string what);
  result_fields_t seen;
  keys[0].queue.push_back(key);
  wait_keys();
  seen = model.last_result[0];
  model.check(seen == expected, $sformatf(
              "%s: expected %s, seen %s", what, result_text(expected), result_text(seen)));
endtask

function automatic result_fields_t miss_result(key_data_t key);
  return route_result(key, 0, 0, 0, 0, 0, 0);
endfunction

// Bucket contents of one group, as lookups at two per clock return them
task automatic observe_buckets(key_data_t bucket_key[BUCKET_COUNT],
                               output logic [15:0] hop[BUCKET_COUNT],
                               output bit hit[BUCKET_COUNT]);
  watch_start();
  for (int b = 0; b < BUCKET_COUNT; b++) keys[b%2].queue.push_back(bucket_key[b]);
  watch_stop();
  for (int b = 0; b < BUCKET_COUNT; b++) begin
    hop[b] = '0;
    hit[b] = 0;
  end
  for (int lane = 0; lane < 2; lane++)
  for (int i = 0; i < watched_results[lane].size(); i++) begin
    result_fields_t seen;
    logic [6:0] bucket;
    seen = watched_results[lane][i].data;
    bucket = flow_bucket(watched_keys[lane][i].key, model.hash_seed, model.hash_rotate);
    hop[bucket] = seen.next_hop;
    hit[bucket] = seen.status == STATUS_HIT;
  end
endtask

// Commands at the ends of their fields, in the VRF and family corners
task automatic test_field_limits();
  localparam logic [63:0] LOW_DATA = 64'h0123_4567_89AB_CDEF;
  localparam logic [63:0] HIGH_DATA = 64'hFEDC_BA98_7654_3210;
  localparam logic [127:0] ONES = '1;
  beat_t beats[$];
  beat_t head;
  logic [15:0] tags[$];
  logic [15:0] tag;
  key_data_t bucket_key[BUCKET_COUNT];
  logic [15:0] seen_hop[BUCKET_COUNT];
  bit seen_hit[BUCKET_COUNT];
  key_data_t key;
  port_hops(1, 4);

  // Write the first and last next hops with every reserved bit set
  step("next hops 0 and 65535 with reserved bits set");
  head = beat_head(OP_NEXT_HOP_WRITE, 0);
  head[31:24] = 8'hFF;
  head[127:48] = '1;
  head[47:32] = 16'd0;
  beats = '{head, {64'hFFFF_FFFF_FFFF_FFFF, LOW_DATA}};
  tags.push_back(beats_command(beats));
  head[47:32] = 16'hFFFF;
  beats = '{head, {64'hFFFF_FFFF_FFFF_FFFF, HIGH_DATA}};
  tags.push_back(beats_command(beats));

  // Fill group 4095 from hop 65535 and group 0 by bucket writes
  step("groups 0 and 4095 at the index limits");
  head = beat_head(OP_MEMBER_ADD, 0);
  head[31:24] = 8'hFF;
  head[127:60] = '1;
  head[43:32] = 12'hFFF;
  head[59:44] = 16'hFFFF;
  beats = '{head};
  tags.push_back(beats_command(beats));
  head[59:44] = 16'h0000;
  beats = '{head};
  tags.push_back(beats_command(beats));
  tags.push_back(write_bucket(0, 127, 16'hFFFF));
  tags.push_back(write_bucket(0, 127, 16'h0000));
  void'(barrier());
  wait_commands();
  foreach (tags[i]) expect_completion(tags[i], CODE_NONE, 0, "setup at the limits");
  tags.delete();

  // Add routes whose beat 0 has every reserved bit set and whose prefix has
  // every bit beyond its length set
  step("route adds in VRFs 0, 1022 and 1023");
  begin
    limit_route_t adds[$];
    adds = '{
        '{10'd1023, FAMILY_IPV4, 32, {96'd0, 32'hFFFF_FFFF}, hop_target(16'hFFFF)},
        '{10'd0, FAMILY_IPV4, 32, 128'd0, hop_target(0)},
        '{10'd1023, FAMILY_IPV6, 128, ONES, hop_target(0)},
        '{10'd1023, FAMILY_IPV6, 1, ONES, hop_target(1)},
        '{10'd1023, FAMILY_IPV4, 1, {96'd0, 32'h7FFF_FFFF}, hop_target(2)},
        '{10'd1022, FAMILY_IPV4, 8, {96'd0, 32'h0AFF_FFFF}, hop_target(3)},
        '{10'd1023, FAMILY_IPV6, 8, {8'h0A, 120'd0}, hop_target(4)},
        '{10'd1022, FAMILY_IPV6, 0, ONES, hop_target(16'hFFFF)},
        '{10'd1023, FAMILY_IPV4, 0, ONES, group_target(4095)},
        '{10'd0, FAMILY_IPV4, 16, {96'd0, 32'hC0A8_FFFF}, group_target(0)}
    };
    foreach (adds[i]) begin
      head = beat_route(OP_ROUTE_ADD, 0, adds[i].vrf, adds[i].family, 8'(adds[i].length),
                        adds[i].target, 0);
      head[31:24] = 8'hFF;
      head[127:68] = '1;
      beats = '{head, adds[i].prefix};
      tags.push_back(beats_command(beats));
      installed.push_back('{adds[i].vrf, adds[i].family, adds[i].length,
                            mask_prefix(adds[i].prefix, adds[i].family, adds[i].length)});
    end
  end
  wait_commands();
  foreach (tags[i]) expect_completion(tags[i], CODE_NONE, 0, "route add at the limits");
  tags.delete();

  // Check each answer against the routes as the test placed them
  step("lookups at the ends of each route");
  key = random_key(1023, FAMILY_IPV4, {96'd0, 32'hFFFF_FFFF});
  expect_lookup(key, route_result(key, 1, 32, 0, 0, 16'hFFFF, HIGH_DATA), "VRF 1023 /32 at all ones");
  key = random_key(0, FAMILY_IPV4, 128'd0);
  expect_lookup(key, route_result(key, 1, 32, 0, 0, 0, LOW_DATA), "VRF 0 /32 at zero");
  key = random_key(0, FAMILY_IPV4, 128'd1);
  expect_lookup(key, miss_result(key), "VRF 0 next to its /32");
  key = random_key(1023, FAMILY_IPV6, ONES);
  expect_lookup(key, route_result(key, 1, 128, 0, 0, 0, LOW_DATA), "VRF 1023 IPv6 /128");
  key = random_key(1023, FAMILY_IPV6, ONES - 1);
  expect_lookup(key, route_result(key, 1, 1, 0, 0, 1, port_hop_data(1)), "VRF 1023 IPv6 /1");
  key = random_key(1023, FAMILY_IPV6, {1'b0, {127{1'b1}}});
  expect_lookup(key, miss_result(key), "VRF 1023 IPv6 below its /1");
  key = random_key(1023, FAMILY_IPV6, {8'h0A, 120'd77});
  expect_lookup(key, route_result(key, 1, 8, 0, 0, 4, port_hop_data(4)), "VRF 1023 IPv6 /8");
  key = random_key(1023, FAMILY_IPV4, {96'd0, 32'h0A00_0001});
  expect_lookup(key, route_result(key, 1, 1, 0, 0, 2, port_hop_data(2)), "VRF 1023 IPv4 /1");
  key = random_key(1022, FAMILY_IPV4, {96'd0, 32'h0A00_0001});
  expect_lookup(key, route_result(key, 1, 8, 0, 0, 3, port_hop_data(3)), "VRF 1022 IPv4 /8");
  key = random_key(1022, FAMILY_IPV4, {96'd0, 32'h0B00_0001});
  expect_lookup(key, miss_result(key), "VRF 1022 IPv4 without a default");
  key = random_key(1022, FAMILY_IPV6, {8'h0A, 120'd1});
  expect_lookup(key, route_result(key, 1, 0, 0, 0, 16'hFFFF, HIGH_DATA), "VRF 1022 IPv6 default");
  key = random_key(1021, FAMILY_IPV6, {8'h0A, 120'd1});
  expect_lookup(key, miss_result(key), "VRF 1021 empty");

  // Group 4095 splits its buckets at 64, with hop 0 in the low half
  step("VRF 1023 default through group 4095");
  bucket_keys(1023, {96'd0, 32'h8000_0000}, 1, bucket_key);
  observe_buckets(bucket_key, seen_hop, seen_hit);
  for (int b = 0; b < BUCKET_COUNT; b++)
    model.check(seen_hit[b] && seen_hop[b] == (b < 64 ? 16'h0000 : 16'hFFFF), $sformatf(
                "group 4095 bucket %0d: expected hop %0d, seen hit %0d hop %0d",
                b,
                b < 64 ? 0 : 65535,
                seen_hit[b],
                seen_hop[b]
                ));
  key = bucket_key[127];
  expect_lookup(key, route_result(key, 1, 0, 1, 4095, 16'hFFFF, HIGH_DATA),
                "VRF 1023 default in bucket 127 of group 4095");

  step("group 0 with one bucket rewritten");
  bucket_keys(0, {96'd0, 32'hC0A8_0000}, 16, bucket_key);
  observe_buckets(bucket_key, seen_hop, seen_hit);
  for (int b = 0; b < BUCKET_COUNT; b++)
    model.check(seen_hit[b] && seen_hop[b] == (b == 127 ? 16'h0000 : 16'hFFFF), $sformatf(
                "group 0 bucket %0d: expected hop %0d, seen hit %0d hop %0d",
                b,
                b == 127 ? 0 : 65535,
                seen_hit[b],
                seen_hop[b]
                ));
  probe_installed();

  // Delete with reserved bits set, bits beyond the length set, and covering
  // fields that a covering length of 0 must leave unread
  step("route deletes at the limits");
  begin
    limit_delete_t deletes[$];
    deletes = '{
        '{10'd1023, FAMILY_IPV4, 32, {96'd0, 32'hFFFF_FFFF}, '{1'b1, 16'hFFFF}, 0},
        '{10'd0, FAMILY_IPV4, 32, 128'd0, '{1'b1, 16'hFFFF}, 0},
        '{10'd1023, FAMILY_IPV6, 128, ONES, hop_target(1), 1},
        '{10'd1023, FAMILY_IPV4, 1, {96'd0, 32'h7FFF_FFFF}, '{1'b1, 16'hF000}, 0},
        '{10'd1022, FAMILY_IPV6, 0, ONES, '{1'b1, 16'hFFFF}, 0}
    };
    foreach (deletes[i]) begin
      head = beat_route(OP_ROUTE_DELETE, 0, deletes[i].vrf, deletes[i].family,
                        8'(deletes[i].length), deletes[i].covering,
                        8'(deletes[i].covering_length));
      head[31:24] = 8'hFF;
      head[127:76] = '1;
      beats = '{head, deletes[i].prefix};
      tags.push_back(beats_command(beats));
      foreach (installed[j])
      if (installed[j].vrf == deletes[i].vrf && installed[j].family == deletes[i].family &&
          installed[j].length == deletes[i].length) begin
        installed.delete(j);
        break;
      end
    end
  end
  wait_commands();
  foreach (tags[i]) expect_completion(tags[i], CODE_NONE, 0, "route delete at the limits");
  tags.delete();

  step("lookups after the deletes");
  key = random_key(1023, FAMILY_IPV4, {96'd0, 32'hFFFF_FFFF});
  bucket_keys(1023, {96'd0, 32'hFFFF_FFFF}, 32, bucket_key);
  key = bucket_key[0];
  expect_lookup(key, route_result(key, 1, 0, 1, 4095, 16'h0000, LOW_DATA),
                "VRF 1023 all ones falls to the default, bucket 0");
  key = random_key(0, FAMILY_IPV4, 128'd0);
  expect_lookup(key, miss_result(key), "VRF 0 /32 deleted");
  key = random_key(1023, FAMILY_IPV6, ONES);
  expect_lookup(key, route_result(key, 1, 1, 0, 0, 1, port_hop_data(1)), "VRF 1023 /128 deleted");
  bucket_keys(1023, {96'd0, 32'h0A00_0001}, 32, bucket_key);
  key = bucket_key[64];
  expect_lookup(key, route_result(key, 1, 0, 1, 4095, 16'hFFFF, HIGH_DATA),
                "VRF 1023 IPv4 /1 deleted, default bucket 64");
  key = random_key(1022, FAMILY_IPV6, {8'h0A, 120'd1});
  expect_lookup(key, miss_result(key), "VRF 1022 IPv6 default deleted");
  key = random_key(1022, FAMILY_IPV4, {96'd0, 32'h0A12_3456});
  expect_lookup(key, route_result(key, 1, 8, 0, 0, 3, port_hop_data(3)), "VRF 1022 /8 kept");
  probe_installed();
endtask

// Reset values, and the tables and groups that a reset in traffic leaves
task automatic check_initial_registers(string what, logic [31:0] start_epoch,
                                       logic [31:0] start_used[32]);
  logic [11:0] address[$];
  logic [31:0] expected[$];
  logic [31:0] value;
  logic [1:0] resp;
  address = '{
      REG_ID,
      REG_VERSION,
      REG_BUILD,
      REG_SIZES,
      REG_STATUS,
      REG_ERR_LOG,
      REG_ERR_COUNT,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_HASH_SEED,
      REG_HASH_ROTATE,
      REG_EPOCH_INFLIGHT0,
      REG_EPOCH_INFLIGHT1,
      REG_LOOKUPS0,
      REG_LOOKUPS1,
      REG_COMMANDS,
      REG_ACL_STATE
  };
  expected = '{
      32'h4752_4642,
      32'h0001_0000,
      32'h0408_1000,
      32'h070A_0C10,
      32'h0000_006F,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  for (int level = 0; level < 16; level++) begin
    address.push_back(12'h180 + 12'(4 * level));
    expected.push_back({16'd511, level == 0 ? 16'd0 : 16'd1});
  end
  for (int t = 0; t < ACL_TABLES; t++) begin
    address.push_back(REG_ACL_TUPLE + 12'(4 * t));
    expected.push_back(0);
  end
  foreach (address[i]) begin
    registers.read(address[i], value, resp);
    model.check(value == expected[i] && resp == RESP_OKAY, $sformatf(
                "%s: register %03h expected %08h OKAY, seen %08h resp %0d",
                what,
                address[i],
                expected[i],
                value,
                resp
                ));
  end
  registers.read(REG_EPOCH, value, resp);
  model.check(value == start_epoch && value[31:16] == 0 && resp == RESP_OKAY, $sformatf(
              "%s: EPOCH expected %08h with limbo empty, seen %08h", what, start_epoch, value));
  for (int level = 0; level < 16; level++)
  for (int kind = 0; kind < 2; kind++) begin
    registers.read(REG_NODE_USED + 12'(8 * level + 4 * kind), value, resp);
    model.check(value == start_used[2*level+kind] && resp == RESP_OKAY, $sformatf(
                "%s: %s[%0d] expected %0d as after the first initialization, seen %0d",
                what,
                kind == 0 ? "NODE_USED" : "RUN_USED",
                level,
                start_used[2*level+kind],
                value
                ));
  end
  model.check(!irq, $sformatf("%s: irq low", what));
endtask

task automatic test_reset_values();
  logic [31:0] start_epoch;
  logic [31:0] start_used[32];
  logic [1:0] resp;
  logic [15:0] tag;
  key_data_t bucket_key[BUCKET_COUNT];
  logic [15:0] seen_hop[BUCKET_COUNT];
  bit seen_hit[BUCKET_COUNT];
  key_data_t key;
  route_t used[$];

  // Take the occupancy of the empty tables as the reference
  registers.read(REG_EPOCH, start_epoch, resp);
  for (int i = 0; i < 32; i++) registers.read(REG_NODE_USED + 12'(4 * i), start_used[i], resp);
  check_initial_registers("after the first initialization", start_epoch, start_used);

  // Set every writable register and leave state in each table
  for (int round = 0; round < 2; round++) begin
    step($sformatf("round %0d: registers, errors, routes and groups", round));
    port_hops(1, 8);
    write_register(REG_IRQ_ENABLE, 32'h3);
    write_register(REG_HASH_SEED, 32'h8BAD_F00D);
    write_register(REG_HASH_ROTATE, 32'd13);
    void'(raw_command(8'h7E, 2));
    void'(member_command(OP_MEMBER_ADD, 4095, 5));
    void'(member_command(OP_MEMBER_ADD, 4095, 6));
    void'(member_command(OP_MEMBER_ADD, 0, 7));
    void'(add_route(1023, FAMILY_IPV4, 0, 0, group_target(4095)));
    void'(add_route(1023, FAMILY_IPV6, 0, 0, hop_target(1)));
    void'(add_route(0, FAMILY_IPV4, 0, 0, group_target(0)));
    void'(add_route(0, FAMILY_IPV6, 0, 0, hop_target(2)));
    void'(add_route(1023, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), hop_target(3)));
    void'(add_route(1023, FAMILY_IPV6, 48, {48'h2001_0db8_0001, 80'd0}, hop_target(4)));
    void'(add_route(0, FAMILY_IPV4, 32, ipv4(192, 0, 2, 1), hop_target(8)));
    wait_commands();
    used = installed;
    probe_installed();
    check_register(REG_ERR_LOG);
    check_register(REG_ERR_COUNT);
    check_register(REG_IRQ_STATUS);
    check_register(REG_COMMANDS);
    check_register(REG_LOOKUPS0);
    model.check(irq, "irq high before the reset");

    // Reset while keys and a route command are in flight
    step("reset in traffic");
    feeder_focus = used;
    start_feeder();
    void'(add_route(1023, FAMILY_IPV4, 16, ipv4(10, 9, 0, 0), hop_target(5)));
    repeat (40 + random.below(200)) @(negedge clk);
    stop_feeder();
    apply_reset(4 + random.below(4));
    installed.delete();
    feeder_focus.delete();
    wait_ready();
    check_initial_registers($sformatf("round %0d after the reset", round), start_epoch,
                            start_used);

    // Every VRF is empty again
    step("tables after the reset");
    foreach (used[i]) begin
      key = key_near(used[i]);
      expect_lookup(key, miss_result(key), $sformatf(
                    "VRF %0d %s /%0d after the reset",
                    used[i].vrf,
                    used[i].family ? "IPv6" : "IPv4",
                    used[i].length
                    ));
    end

    // Groups have no members, so remove and replace find nothing and the
    // first add or bucket write fills every bucket
    step("groups after the reset");
    tag = member_command(OP_MEMBER_REMOVE, 4095, 5);
    wait_commands();
    expect_completion(tag, CODE_NOT_MEMBER, 0, "remove from group 4095 after the reset");
    tag = member_command(OP_MEMBER_REPLACE, 0, 7, 9);
    wait_commands();
    expect_completion(tag, CODE_NOT_MEMBER, 0, "replace in group 0 after the reset");
    port_hops(1, 8);
    void'(add_route(1023, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), group_target(4095)));
    wait_commands();
    bucket_keys(1023, ipv4(10, 0, 0, 0), 8, bucket_key);
    observe_buckets(bucket_key, seen_hop, seen_hit);
    for (int b = 0; b < BUCKET_COUNT; b++)
      model.check(!seen_hit[b], $sformatf("group 4095 bucket %0d: expected a miss after the reset", b));
    tag = write_bucket(4095, 9, 6);
    wait_commands();
    expect_completion(tag, CODE_NONE, 0, "first bucket write after the reset");
    observe_buckets(bucket_key, seen_hop, seen_hit);
    for (int b = 0; b < BUCKET_COUNT; b++)
      model.check(seen_hit[b] && seen_hop[b] == 6, $sformatf(
                  "group 4095 bucket %0d: expected hop 6 in every bucket, seen hit %0d hop %0d",
                  b,
                  seen_hit[b],
                  seen_hop[b]
                  ));
    tag = member_command(OP_MEMBER_ADD, 0, 7);
    wait_commands();
    expect_completion(tag, CODE_NONE, 0, "first member add to group 0 after the reset");
    void'(delete_route(1023, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0)));
    void'(member_command(OP_MEMBER_REMOVE, 4095, 6));
    void'(member_command(OP_MEMBER_REMOVE, 0, 7));
    wait_commands();
    limbo_empty();
  end
endtask

// A completion waits for the last beat, also when beat 0 already fails
task automatic send_held(beat_t beats[$], int unsigned gap, logic [7:0] code, string what);
  logic [15:0] tag;
  longint last_taken;
  tag = commands.tag();
  beats[0][23:8] = tag;
  foreach (beats[i]) void'(plan.command_beat(beats[i], i == beats.size() - 1, 0));
  plan.outstanding.delete();
  plan.history.delete();
  for (int i = 0; i < beats.size(); i++) begin
    commands.push(beats[i], i == beats.size() - 1);
    while (commands.busy()) @(negedge clk);
    if (i == beats.size() - 1) last_taken = cycle;
    else begin
      repeat (gap) @(negedge clk);
      model.check(!model.code_of_tag.exists(tag) && !completion_if.tvalid, $sformatf(
                  "%s: completion before beat %0d of %0d was offered", what, i + 1, beats.size()));
    end
  end
  wait_commands();
  expect_completion(tag, code, 0, what);
  model.check(watched_done.exists(tag) && watched_done[tag] >= last_taken - 1, $sformatf(
              "%s: completion in cycle %0d, last beat taken by cycle %0d",
              what,
              watched_done.exists(tag) ? watched_done[tag] : -1,
              last_taken
              ));
endtask

task automatic test_held_beats();
  beat_t head;
  beat_t beats[$];
  logic [31:0] count_before;
  port_hops(1, 8);
  void'(add_route(6, FAMILY_IPV4, 16, ipv4(10, 6, 0, 0), hop_target(1)));
  void'(add_route(6, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(2)));
  wait_commands();
  feeder_focus = '{'{6, FAMILY_IPV4, 16, ipv4(10, 6, 0, 0)}, '{6, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}}};
  start_feeder();
  port_watch_on = 1;
  count_before = model.completions_sent;

  step("bad opcode of four beats, 300 cycles apart");
  beats = '{beat_head(8'h7E, 0), 128'd1, 128'd2, 128'd3};
  send_held(beats, 300, CODE_BAD_OPCODE, "bad opcode");

  step("route adds that fail their fields at beat 0");
  head = beat_route(OP_ROUTE_ADD, 0, 6, FAMILY_IPV4, 40, hop_target(1), 0);
  beats = '{head, ipv4(10, 6, 1, 0)};
  send_held(beats, 500, CODE_BAD_FIELD, "IPv4 length 40");
  head = beat_route(OP_ROUTE_ADD, 0, 6, FAMILY_IPV4, 24, group_target(4096), 0);
  beats = '{head, ipv4(10, 6, 1, 0)};
  send_held(beats, 500, CODE_BAD_FIELD, "group 4096");
  head = beat_route(OP_ROUTE_DELETE, 0, 6, FAMILY_IPV4, 16, hop_target(1), 16);
  beats = '{head, ipv4(10, 6, 0, 0)};
  send_held(beats, 500, CODE_BAD_FIELD, "covering length equal to the length");

  step("frames one beat too long and an unsupported command");
  head = beat_route(OP_ROUTE_ADD, 0, 6, FAMILY_IPV4, 24, hop_target(1), 0);
  beats = '{head, ipv4(10, 6, 1, 0), 128'd0};
  send_held(beats, 400, CODE_BAD_FRAME, "route add of three beats");
  beats = '{beat_head(OP_BARRIER, 0), 128'd0};
  send_held(beats, 400, CODE_BAD_FRAME, "barrier of two beats");
  beats = '{beat_head(OP_ACL_INSERT, 0), 128'd0, 128'd0, 128'd0};
  send_held(beats, 200, CODE_UNSUPPORTED, "ACL insert");

  // Valid commands whose effect must wait for their last beat
  step("valid commands with the last beat held");
  head = beat_head(OP_NEXT_HOP_WRITE, 0);
  head[47:32] = 16'd1;
  beats = '{head, 128'h0000_0000_0000_0000_5555_AAAA_0000_0001};
  send_held(beats, 600, CODE_NONE, "next-hop write");
  head = beat_route(OP_ROUTE_ADD, 0, 6, FAMILY_IPV4, 24, hop_target(3), 0);
  beats = '{head, ipv4(10, 6, 1, 0)};
  send_held(beats, 600, CODE_NONE, "route add");
  installed.push_back('{6, FAMILY_IPV4, 24, ipv4(10, 6, 1, 0)});
  feeder_focus.push_back('{6, FAMILY_IPV4, 24, ipv4(10, 6, 1, 0)});
  head = beat_route(OP_ROUTE_DELETE, 0, 6, FAMILY_IPV4, 24, hop_target(1), 16);
  beats = '{head, ipv4(10, 6, 1, 0)};
  send_held(beats, 600, CODE_NONE, "route delete");
  installed.pop_back();

  stop_feeder();
  port_watch_on = 0;
  model.check(model.completions_sent == count_before + 10, $sformatf(
              "%0d completions for 10 commands", model.completions_sent - count_before));
  check_register(REG_COMMANDS);
  check_register(REG_ERR_COUNT);
  probe_installed();
  feeder_focus.delete();
endtask

// Member add, remove, replace and bucket write up to 128 members
task automatic check_member_add(logic [15:0] previous[BUCKET_COUNT], logic [15:0] current[BUCKET_COUNT],
                                bit hit[BUCKET_COUNT], logic [15:0] added, int unsigned members,
                                string what);
  int unsigned held[logic [15:0]];
  int unsigned quota;
  bit ok;
  ok = 1;
  quota = BUCKET_COUNT / (members + 1);
  for (int b = 0; b < BUCKET_COUNT; b++) begin
    held[current[b]]++;
    if (!hit[b] || (members != 0 && current[b] != previous[b] && current[b] != added)) ok = 0;
  end
  if (!held.exists(added) || held[added] != quota || held.num() != members + 1) ok = 0;
  foreach (held[hop]) if (hop != added && held[hop] != quota && held[hop] != quota + 1) ok = 0;
  model.check(ok, $sformatf(
              "%s: hop %0d should take exactly %0d buckets from the others, each left with %0d or %0d, and %0d members (seen %0d members, %0d buckets of the new one)",
              what,
              added,
              quota,
              quota,
              quota + 1,
              members + 1,
              held.num(),
              held.exists(
                  added
              ) ? held[added] : 0
              ));
endtask

task automatic check_only_moved(logic [15:0] previous[BUCKET_COUNT], logic [15:0] current[BUCKET_COUNT],
                                bit hit[BUCKET_COUNT], logic [15:0] moved, logic [15:0] into,
                                int unsigned members, string what);
  int unsigned held[logic [15:0]];
  bit ok;
  ok = 1;
  for (int b = 0; b < BUCKET_COUNT; b++) begin
    held[current[b]]++;
    if (!hit[b] || current[b] == moved) ok = 0;
    if (previous[b] != moved && current[b] != previous[b]) ok = 0;
    if (into != moved && previous[b] == moved && current[b] != into) ok = 0;
  end
  model.check(ok && held.num() == members, $sformatf(
              "%s: only the buckets of hop %0d may change, %0d members expected, %0d seen",
              what,
              moved,
              members,
              held.num()
              ));
endtask

task automatic test_group_limits();
  localparam logic [11:0] GROUP = 4095;
  localparam int unsigned FIRST = 2000;
  key_data_t bucket_key[BUCKET_COUNT];
  logic [15:0] previous[BUCKET_COUNT];
  logic [15:0] current[BUCKET_COUNT];
  bit hit[BUCKET_COUNT];
  logic [15:0] tag;
  logic [15:0] order[$];
  void'(add_route(1023, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), group_target(GROUP)));
  void'(add_route(1023, FAMILY_IPV4, 8, ipv4(11, 0, 0, 0), group_target(GROUP - 1)));
  wait_commands();
  bucket_keys(1023, ipv4(10, 0, 0, 0), 8, bucket_key);
  for (int b = 0; b < BUCKET_COUNT; b++) previous[b] = '0;

  // Grow the group one member at a time and check every bucket
  step("member adds up to 128 members");
  for (int members = 0; members < BUCKET_COUNT; members++) begin
    tag = member_command(OP_MEMBER_ADD, GROUP, 16'(FIRST + 3 * members));
    wait_commands();
    expect_completion(tag, CODE_NONE, 0, $sformatf("add of member %0d", members + 1));
    observe_buckets(bucket_key, current, hit);
    check_member_add(previous, current, hit, 16'(FIRST + 3 * members), members,
                     $sformatf("add to %0d members", members));
    previous = current;
    if (members % 32 == 31) step($sformatf("%0d members", members + 1));
  end

  step("full group and repeated member");
  tag = member_command(OP_MEMBER_ADD, GROUP, 16'hFFFF);
  wait_commands();
  expect_completion(tag, CODE_GROUP_FULL, 0, "add to 128 members");
  tag = member_command(OP_MEMBER_ADD, GROUP, 16'(FIRST + 30));
  wait_commands();
  expect_completion(tag, CODE_NONE, 1, "add of a member already present");
  tag = member_command(OP_MEMBER_REPLACE, GROUP, 16'(FIRST + 30), 16'(FIRST + 33));
  wait_commands();
  expect_completion(tag, CODE_MEMBER_EXISTS, 0, "replace by a member already present");
  tag = member_command(OP_MEMBER_REPLACE, GROUP, 16'(FIRST + 31), 16'hFFFF);
  wait_commands();
  expect_completion(tag, CODE_NOT_MEMBER, 0, "replace of a hop that is not a member");
  tag = member_command(OP_MEMBER_REPLACE, GROUP, 16'(FIRST + 30), 16'hFFFF);
  wait_commands();
  expect_completion(tag, CODE_NONE, 0, "replace by hop 65535");
  observe_buckets(bucket_key, current, hit);
  check_only_moved(previous, current, hit, 16'(FIRST + 30), 16'hFFFF, 128, "replace in a full group");
  previous = current;

  // Shrink it in a scattered order
  step("member removes down to one member");
  for (int i = 0; i < BUCKET_COUNT; i++) order.push_back(16'(FIRST + 3 * ((i * 37) % 128)));
  foreach (order[i]) if (order[i] == 16'(FIRST + 30)) order[i] = 16'hFFFF;
  for (int i = 0; i < BUCKET_COUNT - 1; i++) begin
    tag = member_command(OP_MEMBER_REMOVE, GROUP, order[i]);
    wait_commands();
    expect_completion(tag, CODE_NONE, 0, $sformatf("remove at %0d members", 128 - i));
    observe_buckets(bucket_key, current, hit);
    check_only_moved(previous, current, hit, order[i], order[i], 127 - i,
                     $sformatf("remove at %0d members", 128 - i));
    previous = current;
    if (i % 32 == 31) step($sformatf("%0d members left", 127 - i));
  end
  tag = member_command(OP_MEMBER_REMOVE, GROUP, order[0]);
  wait_commands();
  expect_completion(tag, CODE_NOT_MEMBER, 0, "remove of a member removed before");
  tag = member_command(OP_MEMBER_REMOVE, GROUP, order[127]);
  wait_commands();
  expect_completion(tag, CODE_NONE, 0, "remove of the last member");
  observe_buckets(bucket_key, current, hit);
  foreach (hit[b]) model.check(!hit[b], $sformatf("bucket %0d: expected a miss in the emptied group", b));

  // Bucket writes that take every bucket from one member
  step("bucket writes that retire a member");
  bucket_keys(1023, ipv4(11, 0, 0, 0), 8, bucket_key);
  for (int member = 0; member < 5; member++)
    void'(member_command(OP_MEMBER_ADD, GROUP - 1, 16'(100 + member)));
  wait_commands();
  observe_buckets(bucket_key, previous, hit);
  for (int b = 0; b < BUCKET_COUNT; b++)
    if (previous[b] == 16'd102) void'(write_bucket(GROUP - 1, 7'(b), 16'd104));
  void'(write_bucket(GROUP - 1, 0, 16'd103));
  wait_commands();
  tag = member_command(OP_MEMBER_REMOVE, GROUP - 1, 102);
  wait_commands();
  expect_completion(tag, CODE_NOT_MEMBER, 0, "remove of a hop that bucket writes retired");
  observe_buckets(bucket_key, previous, hit);
  tag = member_command(OP_MEMBER_REMOVE, GROUP - 1, 103);
  wait_commands();
  expect_completion(tag, CODE_NONE, 0, "remove after the member order changed");
  observe_buckets(bucket_key, current, hit);
  check_only_moved(previous, current, hit, 103, 103, 3, "remove after the member order changed");
  tag = member_command(OP_MEMBER_ADD, GROUP - 1, 16'hFFFF);
  wait_commands();
  expect_completion(tag, CODE_NONE, 0, "add of hop 65535 to uneven buckets");
  previous = current;
  observe_buckets(bucket_key, current, hit);
  check_member_add(previous, current, hit, 16'hFFFF, 3, "add of hop 65535 to three members");
endtask

// Reset inside an IPv6 route add, after its first beat, between its beats or
// in the cycle in which its last beat is offered
typedef enum int {
  CUT_FIRST_BEAT,
  CUT_BETWEEN_BEATS,
  CUT_LAST_BEAT
} cut_point_e;

logic [15:0] cut_tag;
bit cut_watch;
int unsigned cut_completions;

// Count completions that carry the tag of the cut command
always @(posedge clk) begin
  if (!rst && cut_watch && completion_if.tvalid && completion_if.tready &&
      completion_if.tdata[15:0] == cut_tag)
    cut_completions++;
end

// Look up one key on one lane and compare every result field
task automatic expect_lane_result(int lane, key_data_t key, result_fields_t expected, string what);
  longint counted;
  result_fields_t seen;
  counted = model.results_checked[lane];
  keys[lane].queue.push_back(key);
  wait_keys();
  seen = model.last_result[lane];
  model.check(model.results_checked[lane] == counted + 1 && seen == expected, $sformatf(
              "%s, lane %0d: expected %s, seen %s",
              what,
              lane,
              result_text(expected),
              model.results_checked[lane] == counted + 1 ? result_text(seen) : "no result"
              ));
endtask

// Raise reset at once and release it after length cycles
// The caller stands just after a falling edge, so the next rising edge
// already sees the reset and no beat offered in that cycle is taken.
task automatic reset_now(int unsigned length, output int record);
  raise_reset();
  feeder_on = 0;
  installed.delete();
  feeder_focus.delete();
  repeat (length) @(negedge clk);
  record = init_records.size();
  release_reset();
endtask

task automatic cut_route_add(int round, cut_point_e point, logic [31:0] start_epoch,
                             logic [31:0] start_used[32], longint command_ready);
  localparam logic [9:0] VRF = 12;
  string where;
  route_t cut;
  route_t sibling;
  route_t added_v4;
  route_t earlier[$];
  beat_t head;
  key_data_t key;
  logic [15:0] tag;
  logic [15:0] tags[$];
  int unsigned gap;
  int unsigned length;
  int record;
  longint start;
  longint taken;
  int unsigned checks_before;
  checks_before = model.passed + model.failed;
  where = point == CUT_FIRST_BEAT ? "after the first beat" :
      point == CUT_BETWEEN_BEATS ? "between the beats" : "on the last beat";
  cut.vrf = VRF;
  cut.family = FAMILY_IPV6;
  cut.length = round % 2 == 0 ? 48 : 128;
  cut.prefix = round % 2 == 0 ? {16'h2001, 16'h0db8, 16'(32'hC000 + round), 80'd0} :
      {16'h2001, 16'h0db8, 16'(32'hC100 + round), 80'h5};
  sibling = '{VRF, FAMILY_IPV6, 64, {16'h2001, 16'h0db8, 16'(32'hD000 + round), 16'h0001, 64'd0}};
  added_v4 = '{VRF, FAMILY_IPV4, 24, ipv4(10, 12, round, 0)};

  // Set registers, log an error and install routes of both families
  step($sformatf("round %0d: routes, registers and an error ahead of a reset %s", round, where));
  port_hops(1, 8);
  write_register(REG_IRQ_ENABLE, 32'h3);
  write_register(REG_HASH_SEED, random.next() | 32'd1);
  write_register(REG_HASH_ROTATE, 32'(1 + random.below(31)));
  void'(raw_command(8'h7E, 1));
  void'(add_route(VRF, FAMILY_IPV4, 16, ipv4(10, 12, 0, 0), hop_target(1)));
  void'(add_route(VRF, FAMILY_IPV4, 24, ipv4(10, 12, round, 0), hop_target(2)));
  void'(add_route(VRF, FAMILY_IPV6, 0, 0, hop_target(3)));
  void'(add_route(VRF, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(4)));
  wait_commands();
  earlier = installed;
  model.check(irq, $sformatf("round %0d: irq high before the reset", round));

  // Run keys on both lanes, with the results of lane 0 throttled
  results[0].set_backpressure(80, 5, 60);
  feeder_focus = installed;
  feeder_focus.push_back(cut);
  start_feeder();
  repeat (200 + random.below(800)) @(negedge clk);

  // Send beat 0, and beat 1 right behind it when the reset falls on beat 1 at once
  gap = point == CUT_FIRST_BEAT || (point == CUT_LAST_BEAT && round < 3) ? 0 : 1 + random.below(400);
  head = beat_route(OP_ROUTE_ADD, 0, cut.vrf, cut.family, 8'(cut.length), hop_target(7), 0);
  tag = commands.tag();
  head[23:8] = tag;
  cut_tag = tag;
  cut_completions = 0;
  cut_watch = 1;
  commands.push(head, 0);
  if (point == CUT_LAST_BEAT && gap == 0) commands.push(cut.prefix, 1);
  start = cycle;
  do begin
    @(negedge clk);
    #1;
  end while (model.pending_beats.size() == 0 && cycle - start < 10000);
  taken = cycle;

  // Hold beat 1 back, or offer it after the gap
  if (point == CUT_BETWEEN_BEATS) begin
    repeat (gap) @(negedge clk);
    #1;
  end else if (point == CUT_LAST_BEAT && gap != 0) begin
    repeat (gap) @(negedge clk);
    #1;
    commands.push(cut.prefix, 1);
    @(negedge clk);
    #1;
  end

  // Confirm the cut point before the reset rises
  model.check(model.pending_beats.size() == 1, $sformatf(
              "round %0d stimulus: beat 0 of tag %0h taken and beat 1 not taken when reset rises",
              round,
              tag
              ));
  if (point == CUT_LAST_BEAT)
    model.check(command_if.tvalid && command_if.tlast && command_if.tdata == cut.prefix, $sformatf(
                "round %0d stimulus: beat 1 offered in the cycle in which reset rises", round));
  else
    model.check(!command_if.tvalid, $sformatf(
                "round %0d stimulus: no beat offered when reset rises", round));
  model.check(model.lane_queue[0].size() != 0 && model.lane_queue[1].size() != 0, $sformatf(
              "round %0d stimulus: lookups in flight on both lanes when reset rises (%0d and %0d)",
              round,
              model.lane_queue[0].size(),
              model.lane_queue[1].size()
              ));
  length = round < 3 ? 1 : 2 + random.below(5);
  step($sformatf("round %0d: reset of %0d cycles %s of %s, %0d cycles after beat 0 was taken, %0d and %0d keys in flight",
                 round, length, where, prefix_text(cut.vrf, cut.family, cut.prefix, cut.length),
                 cycle - taken, model.lane_queue[0].size(), model.lane_queue[1].size()));
  reset_now(length, record);

  // Wait for initialization and read every register at its reset value
  wait_ready();
  check_init_record(record, $sformatf("round %0d", round));
  model.check(init_records[record].ready[2] - init_records[record].released == command_ready, $sformatf(
              "round %0d: cmd_tready first high %0d cycles after reset ends, %0d after the first reset",
              round,
              init_records[record].ready[2] - init_records[record].released,
              command_ready
              ));
  check_initial_registers($sformatf("round %0d after the reset", round), start_epoch, start_used);

  // Check that the cut route and the routes from before the reset miss on both lanes
  step($sformatf("round %0d: tables after the reset", round));
  for (int lane = 0; lane < 2; lane++) begin
    key = key_near(cut);
    expect_lane_result(lane, key, miss_result(key), $sformatf("round %0d: cut route after the reset", round));
    foreach (earlier[i]) begin
      key = key_near(earlier[i]);
      expect_lane_result(lane, key, miss_result(key), $sformatf(
                         "round %0d: %s after the reset",
                         round,
                         prefix_text(earlier[i].vrf, earlier[i].family, earlier[i].prefix, earlier[i].length)
                         ));
    end
  end

  // Send next-hop writes and route adds of both families with keys on both lanes
  step($sformatf("round %0d: commands after the reset", round));
  feeder_focus = '{cut, sibling, added_v4};
  start_feeder();
  if (round % 2 == 0) begin
    tags.push_back(write_hop(9, port_hop_data(9)));
    tags.push_back(write_hop(10, port_hop_data(10)));
    tags.push_back(barrier());
    tags.push_back(add_route(sibling.vrf, sibling.family, sibling.length, sibling.prefix, hop_target(9)));
    tags.push_back(add_route(added_v4.vrf, added_v4.family, added_v4.length, added_v4.prefix, hop_target(10)));
  end else begin
    tags.push_back(add_route(sibling.vrf, sibling.family, sibling.length, sibling.prefix, hop_target(9)));
    tags.push_back(add_route(added_v4.vrf, added_v4.family, added_v4.length, added_v4.prefix, hop_target(10)));
    tags.push_back(write_hop(9, port_hop_data(9)));
    tags.push_back(write_hop(10, port_hop_data(10)));
  end
  wait_commands();
  stop_feeder();
  wait_keys();
  foreach (tags[i])
    expect_completion(tags[i], CODE_NONE, 0, $sformatf("round %0d: command %0d after the reset", round, i));

  // Look up both families on both lanes, and the cut route still absent
  for (int lane = 0; lane < 2; lane++) begin
    key = key_near(sibling);
    expect_lane_result(lane, key, route_result(key, 1, 64, 0, 0, 9, port_hop_data(9)),
                       $sformatf("round %0d: IPv6 /64 added after the reset", round));
    key = key_near(added_v4);
    expect_lane_result(lane, key, route_result(key, 1, 24, 0, 0, 10, port_hop_data(10)),
                       $sformatf("round %0d: IPv4 /24 added after the reset", round));
    key = random_key(VRF, FAMILY_IPV4, ipv4(10, 12, 250, random.below(256)));
    expect_lane_result(lane, key, miss_result(key),
                       $sformatf("round %0d: IPv4 /16 of before the reset", round));
    key = key_near(cut);
    expect_lane_result(lane, key, miss_result(key),
                       $sformatf("round %0d: cut route after the new commands", round));
  end

  // Send the cut route in full
  tag = add_route(cut.vrf, cut.family, cut.length, cut.prefix, hop_target(10));
  wait_commands();
  expect_completion(tag, CODE_NONE, 0, $sformatf("round %0d: cut route sent again", round));
  for (int lane = 0; lane < 2; lane++) begin
    key = key_near(cut);
    expect_lane_result(lane, key, route_result(key, 1, cut.length, 0, 0, 10, port_hop_data(10)),
                       $sformatf("round %0d: cut route sent again", round));
  end

  // Check that counters and logs follow the commands since the reset
  check_register(REG_COMMANDS);
  check_register(REG_ERR_COUNT);
  check_register(REG_ERR_LOG);
  check_register(REG_IRQ_STATUS);
  check_register(REG_LOOKUPS0);
  check_register(REG_LOOKUPS1);
  check_register(REG_HASH_SEED);
  model.check(cut_completions == 0, $sformatf(
              "round %0d: %0d completions of the cut tag %0h, none expected", round, cut_completions, tag));
  cut_watch = 0;
  results[0].set_backpressure(100, 0, 0);
  step($sformatf("round %0d: %0d checks", round, model.passed + model.failed - checks_before));
endtask

task automatic test_reset_command();
  cut_point_e point[3] = '{CUT_FIRST_BEAT, CUT_BETWEEN_BEATS, CUT_LAST_BEAT};
  logic [31:0] start_epoch;
  logic [31:0] start_used[32];
  logic [1:0] resp;
  longint command_ready;
  int unsigned checks_before;
  checks_before = model.passed + model.failed;

  // Take the registers and the command port after the first reset as the reference
  registers.read(REG_EPOCH, start_epoch, resp);
  for (int i = 0; i < 32; i++) registers.read(REG_NODE_USED + 12'(4 * i), start_used[i], resp);
  command_ready = init_records[0].ready[2] - init_records[0].released;
  step($sformatf("cmd_tready first high %0d cycles after the first reset ends", command_ready));

  for (int round = 0; round < 6; round++)
    cut_route_add(round, point[round%3], start_epoch, start_used, command_ready);
  model.check(model.passed + model.failed > checks_before, "reset_command made no check");
endtask

`GR_TEST("hash_change", test_hash_change())
`GR_TEST("ipv4_upper", test_ipv4_upper())
`GR_TEST("ready_valid", test_ready_valid())
`GR_TEST("init_time", test_init_time())
`GR_TEST("unsupported", test_unsupported())
`GR_TEST("field_limits", test_field_limits())
`GR_TEST("reset_values", test_reset_values())
`GR_TEST("held_beats", test_held_beats())
`GR_TEST("group_limits", test_group_limits())
`GR_TEST("reset_command", test_reset_command())
