// Top-level tests

typedef struct {
  logic [9:0]   vrf;
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
} route_t;

typedef struct {
  logic [31:0] prefix;
  int unsigned length;
  int unsigned hop;
} fanout_route_t;

route_t installed[$];
bit feeder_on;
route_t feeder_focus[$];
int unsigned feeder_depth = 8;
int unsigned feeder_focus_percent = 70;
longint dense_times[$];

// Progress line
function automatic void step(string text);
  $display("[%0t] cycle %0d: %s (%0d passed, %0d failed)", $time, cycle, text, model.passed,
           model.failed + dut.chk.failures);
  $fflush();
endfunction

// Copy newly queued command beats into the plan, which tracks the table as queued
function automatic void feed_plan(int unsigned first_beat);
  for (int i = first_beat; i < commands.beats.size(); i++)
  void'(plan.command_beat(commands.beats[i], commands.lasts[i], 0));
  plan.outstanding.delete();
  plan.history.delete();
endfunction

function automatic logic [15:0] add_route(logic [9:0] vrf, logic family, int unsigned length,
                                          logic [127:0] prefix, target_t target);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.route_add(vrf, family, length, prefix, target);
  feed_plan(first_beat);
  installed.push_back('{vrf, family, length, mask_prefix(prefix, family, length)});
  return tag;
endfunction

function automatic logic [15:0] delete_route(logic [9:0] vrf, logic family, int unsigned length,
                                             logic [127:0] prefix);
  int unsigned first_beat;
  logic [15:0] tag;
  match_t covering;
  first_beat = commands.beats.size();
  covering = plan.covering_of(vrf, family, prefix, length);
  tag = commands.route_delete(
      vrf,
      family,
      length,
      prefix,
      covering.found ? covering.target : '0,
      covering.found ? covering.length : 0
  );
  feed_plan(first_beat);
  foreach (installed[i]) begin
    if (installed[i].vrf == vrf && installed[i].family == family &&
        installed[i].length == length &&
        installed[i].prefix == mask_prefix(
            prefix, family, length
        )) begin
      installed.delete(i);
      break;
    end
  end
  return tag;
endfunction

function automatic logic [15:0] write_hop(logic [15:0] hop, logic [63:0] data);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.hop_write(hop, data);
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] write_bucket(logic [11:0] group, logic [6:0] bucket,
                                             logic [15:0] hop);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.bucket_write(group, bucket, hop);
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] member_command(logic [7:0] opcode, logic [11:0] group,
                                               logic [15:0] hop, logic [15:0] new_hop = 0);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.member(opcode, group, hop, new_hop);
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] barrier();
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.barrier();
  feed_plan(first_beat);
  return tag;
endfunction

function automatic logic [15:0] raw_command(logic [7:0] opcode, int unsigned count,
                                            beat_t head = '0);
  int unsigned first_beat;
  logic [15:0] tag;
  first_beat = commands.beats.size();
  tag = commands.raw(opcode, count, head);
  feed_plan(first_beat);
  return tag;
endfunction

function automatic target_t hop_target(int unsigned hop);
  return '{ecmp: 1'b0, index: 16'(hop)};
endfunction

function automatic target_t group_target(int unsigned group);
  return '{ecmp: 1'b1, index: 16'(group)};
endfunction

function automatic logic [127:0] ipv4(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
  return {96'd0, 8'(a), 8'(b), 8'(c), 8'(d)};
endfunction

// Random address inside a prefix
function automatic logic [127:0] address_in(logic family, logic [127:0] prefix,
                                            int unsigned length);
  logic [127:0] noise;
  logic [127:0] mask;
  noise = random.wide();
  if (family == FAMILY_IPV4) noise[127:32] = '0;
  mask = mask_prefix('1, family, length);
  return (prefix & mask) | (noise & ~mask);
endfunction

function automatic key_data_t random_key(logic [9:0] vrf, logic family, logic [127:0] address);
  logic [127:0] source;
  source = random.wide();
  if (family == FAMILY_IPV4) source[127:32] = '0;
  return make_key(
      vrf,
      family,
      address,
      source,
      16'(random.next()),
      16'(random.next()),
      8'(random.next()),
      3'(random.next())
  );
endfunction

function automatic key_data_t key_near(route_t route);
  logic [127:0] address;
  address = address_in(route.family, route.prefix, route.length);
  case (random.below(
      4
  ))
    0: address = mask_prefix(address, route.family, route.length);
    1: address = address | ~mask_prefix('1, route.family, route.length);
    default: ;
  endcase
  if (route.family == FAMILY_IPV4) address[127:32] = '0;
  return random_key(route.vrf, route.family, address);
endfunction

function automatic key_data_t any_key();
  route_t route;
  if (installed.size() != 0 && random.percent(80)) begin
    route = installed[random.below(installed.size())];
    if (random.percent(20)) route.length = route.length > 4 ? route.length - 4 : 0;
    return key_near(route);
  end
  route.vrf = random.percent(50) ? 10'(random.below(16)) : 10'(random.next());
  route.family = 1'(random.next());
  route.length = 0;
  route.prefix = '0;
  return key_near(route);
endfunction

// Keep both lanes supplied while the feeder runs
task automatic feeder();
  while (feeder_on) begin
    for (int lane = 0; lane < 2; lane++) begin
      while (keys[lane].queue.size() < feeder_depth) begin
        if (feeder_focus.size() != 0 && random.percent(feeder_focus_percent))
          keys[lane].queue.push_back(key_near(feeder_focus[random.below(feeder_focus.size())]));
        else keys[lane].queue.push_back(any_key());
      end
    end
    @(negedge clk);
  end
endtask

function automatic void start_feeder();
  feeder_on = 1;
  fork
    feeder();
  join_none
endfunction

task automatic stop_feeder();
  feeder_on = 0;
  @(negedge clk);
  @(negedge clk);
endtask

// Hold the test while the command source has a backlog
task automatic throttle_commands(int unsigned high, int unsigned low);
  if (commands.beats.size() <= high) return;
  while (commands.beats.size() >= low) @(negedge clk);
endtask

// Wait for every queued command to complete
task automatic wait_commands(longint limit = 2000000);
  longint start;
  start = cycle;
  while (commands.busy() || model.outstanding.size() != 0 || model.pending_beats.size() != 0) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      model.check(
          0, $sformatf(
          "commands not complete after %0d cycles (%0d open)", limit, model.outstanding.size()));
      return;
    end
  end
endtask

// Wait for every queued key to return
task automatic wait_keys(longint limit = 1000000);
  longint start;
  start = cycle;
  while (keys[0].busy() || keys[1].busy() || model.lane_queue[0].size() != 0 ||
         model.lane_queue[1].size() != 0) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      model.check(0, $sformatf("keys not returned after %0d cycles", limit));
      return;
    end
  end
endtask

task automatic drain(longint limit);
  feeder_on = 0;
  results[0].paused = 0;
  results[1].paused = 0;
  completions.paused = 0;
  wait_commands(limit);
  wait_keys(limit);
  repeat (LOOKUP_LATENCY + 20) @(negedge clk);
  model.check(!result_if[0].tvalid && !result_if[1].tvalid && !completion_if.tvalid,
              "outputs idle after every key and command returned");
endtask

// Register access checked against the model
task automatic check_register(logic [11:0] address);
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] mask;
  logic [1:0] resp;
  bit mapped;
  registers.read(address, value, resp);
  mapped = model.register_expect(address, expected, mask);
  if (!mapped)
    model.check(value == 0 && resp == RESP_SLVERR, $sformatf(
                "read of unmapped %03h: expected 0 SLVERR, seen %08h resp %0d", address, value, resp
                ));
  else
    model.check((value & mask) == (expected & mask) && resp == RESP_OKAY, $sformatf(
                "read of %03h: expected %08h (mask %08h) OKAY, seen %08h resp %0d",
                address,
                expected,
                mask,
                value,
                resp
                ));
endtask

task automatic write_register(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                              logic [1:0] expected_resp = RESP_OKAY);
  logic [1:0] resp;
  registers.write(address, data, strobe, resp);
  model.check(resp == expected_resp, $sformatf(
              "write of %03h: expected resp %0d, seen %0d", address, expected_resp, resp));
endtask

function automatic void report_latency();
  for (int lane = 0; lane < 2; lane++)
  for (int family = 0; family < 2; family++)
  if (latency_count[lane][family] != 0)
    $display(
        "measured latency lane %0d %s: min %0d max %0d over %0d results (make test)",
        lane,
        family != 0 ? "IPv6" : "IPv4",
        latency_min[lane][family],
        latency_max[lane][family],
        latency_count[lane][family]
    );
endfunction

// Check one fixed latency per lane and family when +max_latency is given
// Every lane must return results, and with +both_families each lane must
// return results of both families.
function automatic void check_latency();
  int unsigned limit;
  bit both;
  if (!$value$plusargs("max_latency=%d", limit)) return;
  both = $test$plusargs("both_families");
  for (int lane = 0; lane < 2; lane++) begin
    model.check(latency_count[lane][0] + latency_count[lane][1] != 0,
                $sformatf("lane %0d: no result for the fixed-latency check", lane));
    for (int family = 0; family < 2; family++) begin
      if (latency_count[lane][family] == 0) begin
        model.check(!both, $sformatf("lane %0d %s: no result for the fixed-latency check", lane,
                                     family != 0 ? "IPv6" : "IPv4"));
        continue;
      end
      model.check(latency_min[lane][family] == latency_max[lane][family] &&
                      latency_max[lane][family] <= limit, $sformatf(
                  "lane %0d %s: latency %0d to %0d over %0d results, fixed and at most %0d",
                  lane,
                  family != 0 ? "IPv6" : "IPv4",
                  latency_min[lane][family],
                  latency_max[lane][family],
                  latency_count[lane][family],
                  limit
                  ));
    end
  end
  $display("fixed latency checked against %0d cycles on both lanes", limit);
endfunction

// Load a generated table through the backdoor and into the model
task automatic load_image(string routes_path, string image_path, string groups_path);
  int file;
  int count;
  string line;
  int unsigned vrf, family, length, ecmp, index, level, address;
  logic [127:0] prefix;
  logic [511:0] word;
  logic [18:0] extension;
  logic [63:0] data;
  int unsigned routes_read;
  int unsigned records;

  // Routes into both models
  file = $fopen(routes_path, "r");
  if (file == 0) begin
    model.check(0, {"cannot open ", routes_path});
    return;
  end
  routes_read = 0;
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    count = $sscanf(line, "%d %d %h %d %d %d", vrf, family, prefix, length, ecmp, index);
    if (count != 6) continue;
    model.route_set(make_route_key(10'(vrf), family[0], length, prefix), 1,
                    '{ecmp: ecmp[0], index: 16'(index)});
    plan.route_set(make_route_key(10'(vrf), family[0], length, prefix), 1,
                   '{ecmp: ecmp[0], index: 16'(index)});
    installed.push_back('{10'(vrf), family[0], length, mask_prefix(prefix, family[0], length)});
    routes_read++;
  end
  $fclose(file);

  // Trie words into the design, next-hop data into the models
  file = $fopen(image_path, "r");
  if (file == 0) begin
    model.check(0, {"cannot open ", image_path});
    return;
  end
  records = 0;
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    records++;
    case (line[0])
      "R": begin
        void'($sscanf(line, "R %h %h %h %h", family, vrf, word, extension));
`ifndef GR_STANDIN
        backdoor.write_root(family[0], 10'(vrf), word, extension);
`endif
      end
      "N": begin
        void'($sscanf(line, "N %h %h %h", level, index, word));
`ifndef GR_STANDIN
        backdoor.write_node(level, index, word);
`endif
      end
      "U": begin
        void'($sscanf(line, "U %h %h %h", level, address, word));
`ifndef GR_STANDIN
        backdoor.write_run(level, address, word);
`endif
      end
      "H": begin
        void'($sscanf(line, "H %h %h", index, data));
`ifndef GR_STANDIN
        backdoor.write_next_hop(index, data);
`endif
        model.hop_data[index]  = data;
        model.hop_known[index] = 1;
        plan.hop_data[index]   = data;
        plan.hop_known[index]  = 1;
      end
      default: ;
    endcase
  end
  $fclose(file);
`ifdef GR_STANDIN
  dut.oracle.routes = model.routes;
  dut.oracle.length_count = model.length_count;
  dut.oracle.hop_data = model.hop_data;
  dut.oracle.hop_known = model.hop_known;
`endif
  step($sformatf("loaded %0d routes and %0d image records", routes_read, records));

  // Group members through the command port
  if (groups_path != "") begin
    file = $fopen(groups_path, "r");
    if (file != 0) begin
      while ($fgets(
          line, file
      ) != 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d", index, address) == 2)
          void'(member_command(OP_MEMBER_ADD, 12'(index), 16'(address)));
      end
      $fclose(file);
    end
    wait_commands();
    step("group members added");
  end
endtask

// Build a table through route commands
task automatic build_table(int unsigned count, int unsigned vrfs);
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  for (int group = 0; group < 8; group++)
    for (int member = 0; member < 1 + group; member++)
      void'(member_command(OP_MEMBER_ADD, 12'(group), 16'(member * 3 + group)));
  void'(barrier());
  for (int i = 0; i < count; i++) begin
    logic [9:0] vrf;
    logic family;
    int unsigned length;
    target_t target;
    vrf = 10'(random.below(vrfs));
    family = random.percent(30);
    if (family == FAMILY_IPV4)
      length = random.percent(
          60
      ) ? 24 : (random.percent(
          90
      ) ? 8 + random.below(
          25
      ) : random.below(
          8
      ));
    else
      length = random.percent(
          50
      ) ? 48 : (random.percent(
          90
      ) ? 16 + random.below(
          113
      ) : random.below(
          16
      ));
    target = random.percent(10) ? group_target(random.below(8)) : hop_target(random.below(64));
    void'(add_route(
        vrf,
        family,
        length,
        address_in(
            family, '0, 128
        ) | (family ? {16'h2001, 112'd0} : '0),
        target
    ));
    throttle_commands(64, 32);
  end
  wait_commands();
  step($sformatf("built %0d routes by command", count));
endtask

// Register test
task automatic test_registers();
  logic [11:0] unmapped[$] = '{
      12'h01C,
      12'h028,
      12'h02C,
      12'h038,
      12'h05C,
      12'h0FC,
      12'h1C0,
      12'h1FC,
      12'h280,
      12'h300,
      12'hFFC
  };
  logic [11:0] mapped[$] = '{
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
      REG_EPOCH,
      REG_EPOCH_INFLIGHT0,
      REG_EPOCH_INFLIGHT1,
      REG_LOOKUPS0,
      REG_LOOKUPS1,
      REG_COMMANDS,
      REG_NODE_USED,
      12'h104,
      12'h178,
      12'h17C,
      12'h180,
      12'h1BC,
      REG_ACL_TUPLE,
      12'h27C
  };
  step("register reset values");
  foreach (mapped[i]) check_register(mapped[i]);
  foreach (unmapped[i]) check_register(unmapped[i]);

  step("writes with strobes");
  write_register(REG_HASH_SEED, 32'hA5A5_A5A5);
  check_register(REG_HASH_SEED);
  write_register(REG_HASH_SEED, 32'h1122_3344, 4'b0101);
  check_register(REG_HASH_SEED);
  write_register(REG_HASH_SEED, 32'hFFFF_FFFF, 4'b0000);
  check_register(REG_HASH_SEED);
  write_register(REG_HASH_ROTATE, 32'hFFFF_FFFF);
  check_register(REG_HASH_ROTATE);
  write_register(REG_IRQ_ENABLE, 32'h0000_0003);
  check_register(REG_IRQ_ENABLE);
  write_register(REG_ID, 32'h0);
  check_register(REG_ID);
  write_register(REG_ACL_TUPLE, 32'h1234_5678);
  check_register(REG_ACL_TUPLE);
  foreach (unmapped[i]) write_register(unmapped[i], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
  foreach (mapped[i]) check_register(mapped[i]);

  step("error log and interrupt");
  write_register(REG_IRQ_ENABLE, 32'h0);
  void'(raw_command(8'h7F, 1));
  wait_commands();
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);
  check_register(REG_IRQ_STATUS);
  check_register(REG_COMMANDS);
  model.check(!irq, "irq low while IRQ_ENABLE is 0");
  write_register(REG_IRQ_ENABLE, 32'h1);
  repeat (4) @(negedge clk);
  model.check(irq, "irq high with error status enabled");
  write_register(REG_IRQ_STATUS, 32'h1);
  repeat (4) @(negedge clk);
  model.check(!irq, "irq low after the error status is cleared");
  check_register(REG_IRQ_STATUS);
  write_register(REG_IRQ_ENABLE, 32'h2);
  repeat (4) @(negedge clk);
  model.check(irq, "irq high with completion status enabled");
  write_register(REG_IRQ_STATUS, 32'h3);
  repeat (4) @(negedge clk);
  model.check(!irq, "irq low after every status bit is cleared");
  write_register(REG_IRQ_ENABLE, 32'h0);
  write_register(REG_HASH_SEED, 32'h0);
  write_register(REG_HASH_ROTATE, 32'h0);

  step("lookup counters");
  for (int i = 0; i < 37; i++) keys[0].queue.push_back(any_key());
  for (int i = 0; i < 11; i++) keys[1].queue.push_back(any_key());
  wait_keys();
  check_register(REG_LOOKUPS0);
  check_register(REG_LOOKUPS1);
endtask

// Lookups on a loaded table under every flow-control pattern
task automatic test_lookup();
  string routes_path, image_path, groups_path;
  int unsigned count;
  int unsigned edges;
  if ($value$plusargs("routes=%s", routes_path) && $value$plusargs("image=%s", image_path)) begin
    if (!$value$plusargs("groups=%s", groups_path)) groups_path = "";
    load_image(routes_path, image_path, groups_path);
  end else build_table(400, 8);

  if (!$value$plusargs("keys=%d", count)) count = 20000;

  if (!$value$plusargs("edges=%d", edges)) edges = 3000;
  step($sformatf("directed keys at the edges of %0d routes", edges));
  for (int i = 0; i < edges && i < installed.size(); i++) begin
    route_t route;
    route = installed.size() <= edges ? installed[i] : installed[random.below(installed.size())];
    keys[i%2].queue.push_back(random_key(route.vrf, route.family, route.prefix));
    keys[(i+1)%2].queue.push_back(random_key(
                                  route.vrf,
                                  route.family,
                                  route.prefix | (~mask_prefix(
                                      '1,
                                      route.family,
                                      route.length) & (route.family ? '1 : 128'hFFFF_FFFF))
                                  ));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();

  step("both lanes at full rate");
  for (int i = 0; i < count / 4; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  wait_keys();

  step("random result backpressure");
  results[0].set_backpressure(60, 0, 0);
  results[1].set_backpressure(40, 0, 0);
  keys[0].set_rate(80, 0, 0);
  for (int i = 0; i < count / 4; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  wait_keys();

  step("long result stalls");
  results[0].set_backpressure(90, 5, 3000);
  results[1].set_backpressure(95, 3, 1500);
  keys[0].set_rate(100, 0, 0);
  keys[1].set_rate(100, 40, 60);
  for (int i = 0; i < count / 8; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  wait_keys();

  step("result queue full on one lane while the other runs");
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  keys[1].set_rate(100, 0, 0);
  results[0].paused = 1;
  for (int i = 0; i < 600; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  repeat (2000) @(negedge clk);
  model.check(model.lane_queue[0].size() == KEY_WINDOW && keys[0].busy(), $sformatf(
              "lane 0 holds %0d keys with its result port stalled, expected %0d",
              model.lane_queue[0].size(),
              KEY_WINDOW
              ));
  model.check(!keys[1].busy(), "lane 1 keeps running while lane 0 is stalled");
  results[0].paused = 0;
  wait_keys();

  step("bursty sources");
  keys[0].set_rate(100, 20, 30);
  keys[1].set_rate(100, 5, 3);
  results[0].set_backpressure(85, 2, 200);
  results[1].set_backpressure(85, 2, 200);
  for (int i = 0; i < count / 8; i++) begin
    keys[0].queue.push_back(any_key());
    keys[1].queue.push_back(any_key());
  end
  wait_keys();
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
endtask

// Route command corner cases with lookups in flight
task automatic test_route();
  logic [ 9:0] vrf;
  logic [15:0] tag;
  for (int hop = 0; hop < 128; hop++)
    void'(write_hop(16'(hop), {32'hC0DE_0000 + hop, random.next()}));
  void'(barrier());
  wait_commands();
  results[0].set_backpressure(90, 2, 50);
  results[1].set_backpressure(90, 2, 50);
  start_feeder();

  step("add and delete with covering routes");
  vrf = 5;
  feeder_focus = '{'{vrf, 0, 8, ipv4(10, 0, 0, 0)}, '{vrf, 0, 24, ipv4(10, 1, 2, 0)}};
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(2)));
  void'(add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0), hop_target(3)));
  void'(add_route(vrf, FAMILY_IPV4, 32, ipv4(10, 1, 2, 3), hop_target(4)));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(5)));
  void'(delete_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0)));
  void'(delete_route(vrf, FAMILY_IPV4, 32, ipv4(10, 1, 2, 3)));
  void'(delete_route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 2, 0)));
  wait_commands();

  step("default route add and delete in a loaded VRF");
  feeder_focus = '{'{vrf, 0, 0, 0}, '{vrf, 0, 8, ipv4(10, 0, 0, 0)}};
  void'(add_route(vrf, FAMILY_IPV4, 0, 0, hop_target(6)));
  wait_commands();
  repeat (300) @(negedge clk);
  void'(add_route(vrf, FAMILY_IPV4, 0, 0, hop_target(7)));
  void'(delete_route(vrf, FAMILY_IPV4, 0, 0));
  wait_commands();
  repeat (300) @(negedge clk);

  step("updates that swap a VRF root");
  vrf = 6;
  feeder_focus = '{'{vrf, 0, 0, 0}, '{vrf, 1, 0, 0}};
  void'(add_route(vrf, FAMILY_IPV4, 4, ipv4(16, 0, 0, 0), hop_target(8)));
  void'(add_route(vrf, FAMILY_IPV4, 1, ipv4(128, 0, 0, 0), hop_target(9)));
  void'(add_route(vrf, FAMILY_IPV6, 3, {16'h2000, 112'd0}, hop_target(10)));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(17, 0, 0, 0), hop_target(11)));
  void'(delete_route(vrf, FAMILY_IPV4, 4, ipv4(16, 0, 0, 0)));
  void'(delete_route(vrf, FAMILY_IPV4, 1, ipv4(128, 0, 0, 0)));
  wait_commands();

  step("result stall held across several swaps");
  stop_feeder();
  wait_keys();
  results[0].paused = 1;
  results[1].paused = 1;
  for (int i = 0; i < 200; i++) begin
    keys[0].queue.push_back(random_key(vrf, FAMILY_IPV4, ipv4(16 + i % 4, i, 1, 1)));
    keys[1].queue.push_back(random_key(vrf, FAMILY_IPV6, {16'h2000 + 16'(i), 112'd5}));
  end
  repeat (400) @(negedge clk);
  for (int i = 0; i < 6; i++) begin
    void'(add_route(vrf, FAMILY_IPV4, 6, ipv4(16, 0, 0, 0), hop_target(20 + i)));
    void'(add_route(vrf, FAMILY_IPV6, 2, {16'h2000, 112'd0}, hop_target(30 + i)));
    void'(delete_route(vrf, FAMILY_IPV4, 8, ipv4(17, 0, 0, 0)));
    void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(17, 0, 0, 0), hop_target(40 + i)));
  end
  wait_commands();
  step("stalled results released");
  results[0].paused = 0;
  results[1].paused = 0;
  wait_keys();
  start_feeder();

  step("delete that changes nothing");
  void'(delete_route(vrf, FAMILY_IPV4, 16, ipv4(10, 9, 0, 0)));
  void'(delete_route(vrf, FAMILY_IPV4, 12, ipv4(17, 0, 0, 0)));
  void'(delete_route(vrf, FAMILY_IPV4, 0, 0));
  void'(delete_route(vrf, FAMILY_IPV6, 128, {16'h2000, 112'd1}));
  wait_commands();

  step("node collapse");
  vrf = 7;
  feeder_focus = '{'{vrf, 0, 16, ipv4(10, 1, 0, 0)}};
  void'(add_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 0, 0), hop_target(12)));
  void'(add_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 128, 0), hop_target(12)));
  wait_commands();
  void'(delete_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 128, 0)));
  wait_commands();
  void'(add_route(vrf, FAMILY_IPV4, 0, 0, hop_target(13)));
  void'(add_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 128, 0), hop_target(13)));
  void'(delete_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 0, 0)));
  void'(delete_route(vrf, FAMILY_IPV4, 17, ipv4(10, 1, 128, 0)));
  wait_commands();

  step("large subtree delete");
  vrf = 8;
  feeder_focus = '{'{vrf, 0, 8, ipv4(10, 0, 0, 0)}, '{vrf, 1, 16, {16'h2001, 112'd0}}};
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(14)));
  void'(add_route(vrf, FAMILY_IPV6, 16, {16'h2001, 112'd0}, hop_target(15)));
  for (int i = 0; i < 150; i++) begin
    void'(add_route(
        vrf,
        FAMILY_IPV4,
        24,
        ipv4(
            10, random.below(256), random.below(256), 0
        ),
        hop_target(
            16 + random.below(8))
    ));
    void'(add_route(
        vrf,
        FAMILY_IPV6,
        48 + random.below(
            17
        ),
        {
          16'h2001, 16'(random.next()), 16'(random.next()), 80'd0
        },
        hop_target(
            24 + random.below(8))
    ));
    if (i % 4 == 0)
      void'(add_route(
          vrf,
          FAMILY_IPV4,
          32,
          ipv4(
              10, random.below(256), random.below(256), random.below(256)
          ),
          hop_target(
              32)
      ));
    throttle_commands(64, 32);
  end
  wait_commands();
  model.allow_capacity_errors = 1;
  tag = delete_route(vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0));
  void'(delete_route(vrf, FAMILY_IPV6, 16, {16'h2001, 112'd0}));
  wait_commands();
  model.allow_capacity_errors = 0;
  repeat (500) @(negedge clk);

  step("next-hop reuse right after a route delete");
  vrf = 9;
  feeder_focus = '{'{vrf, 0, 8, ipv4(30, 0, 0, 0)}};
  void'(write_hop(100, 64'hAAAA_0000_0000_0064));
  void'(barrier());
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(30, 0, 0, 0), hop_target(100)));
  wait_commands();
  repeat (200) @(negedge clk);
  void'(delete_route(vrf, FAMILY_IPV4, 8, ipv4(30, 0, 0, 0)));
  wait_commands();
  void'(write_hop(100, 64'hBBBB_0000_0000_0064));
  void'(barrier());
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(30, 1, 0, 0), hop_target(100)));
  wait_commands();

  step("paused lane while route commands run");
  results[1].paused = 1;
  keys[0].set_rate(100, 0, 0);
  feeder_focus = '{'{vrf, 0, 8, ipv4(30, 0, 0, 0)}, '{5, 0, 8, ipv4(10, 0, 0, 0)}};
  for (int i = 0; i < 20; i++) begin
    void'(add_route(
        vrf, FAMILY_IPV4, 12 + i % 8, ipv4(30, 16 * (i % 16), 0, 0), hop_target(50 + i)
    ));
    if (i % 3 == 2)
      void'(delete_route(vrf, FAMILY_IPV4, 12 + (i - 2) % 8, ipv4(30, 16 * ((i - 2) % 16), 0, 0)));
  end
  wait_commands();
  results[1].paused = 0;

  step("default add then an immediate /128 delete in a VRF without a default");
  vrf = 11;
  feeder_focus = '{'{vrf, 1, 128, {16'h2001, 16'h0db8, 96'd1}}};
  feeder_focus_percent = 100;
  void'(add_route(vrf, FAMILY_IPV6, 128, {16'h2001, 16'h0db8, 96'd1}, hop_target(60)));
  wait_commands();
  repeat (300) @(negedge clk);
  void'(add_route(vrf, FAMILY_IPV6, 0, 0, hop_target(61)));
  void'(delete_route(vrf, FAMILY_IPV6, 128, {16'h2001, 16'h0db8, 96'd1}));
  wait_commands();
  repeat (300) @(negedge clk);
  feeder_focus_percent = 70;
  stop_feeder();
endtask

// Errors, each without an effect on the tables
task automatic test_errors();
  beat_t head;
  void'(write_hop(1, 64'h1111));
  void'(add_route(3, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(1)));
  void'(add_route(3, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(1)));
  void'(member_command(OP_MEMBER_ADD, 5, 1));
  void'(add_route(3, FAMILY_IPV4, 8, ipv4(20, 0, 0, 0), group_target(5)));
  wait_commands();
  feeder_focus = '{
      '{3, 0, 16, ipv4(10, 1, 0, 0)},
      '{3, 1, 32, {32'h2001_0db8, 96'd0}},
      '{3, 0, 8, ipv4(20, 0, 0, 0)}
  };
  start_feeder();

  step("bad opcode");
  void'(raw_command(8'h00, 1));
  void'(raw_command(8'h07, 3));
  void'(raw_command(8'hFF, 2));
  void'(add_route(3, FAMILY_IPV4, 24, ipv4(10, 1, 7, 0), hop_target(1)));
  wait_commands();

  step("bad frame");
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV4, 16, hop_target(2), 0);
  void'(raw_command(OP_ROUTE_ADD, 1, head));
  void'(raw_command(OP_ROUTE_ADD, 3, head));
  head = beat_route(OP_ROUTE_DELETE, 0, 3, FAMILY_IPV4, 16, '0, 0);
  void'(raw_command(OP_ROUTE_DELETE, 1, head));
  void'(raw_command(OP_NEXT_HOP_WRITE, 1, {80'd0, 16'd1, 32'd0}));
  void'(raw_command(OP_NEXT_HOP_WRITE, 3, {80'd0, 16'd1, 32'd0}));
  void'(raw_command(OP_BARRIER, 2));
  void'(raw_command(OP_MEMBER_ADD, 2, {68'd0, 16'd9, 12'd5, 32'd0}));
  void'(raw_command(OP_MEMBER_REMOVE, 4, {68'd0, 16'd1, 12'd5, 32'd0}));
  void'(raw_command(OP_BUCKET_WRITE, 2, {61'd0, 16'd9, 7'd3, 12'd5, 32'd0}));
  void'(add_route(3, FAMILY_IPV4, 24, ipv4(10, 1, 8, 0), hop_target(1)));
  wait_commands();

  step("bad field");
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV4, 33, hop_target(2), 0);
  void'(raw_command(OP_ROUTE_ADD, 2, head));
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV6, 129, hop_target(2), 0);
  void'(raw_command(OP_ROUTE_ADD, 2, head));
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV4, 24, group_target(4096), 0);
  void'(raw_command(OP_ROUTE_ADD, 2, head));
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV4, 24, group_target(32'hFFFF), 0);
  void'(raw_command(OP_ROUTE_ADD, 2, head));
  head = beat_route(OP_ROUTE_DELETE, 0, 3, FAMILY_IPV4, 16, hop_target(1), 16);
  void'(raw_command(OP_ROUTE_DELETE, 2, head));
  head = beat_route(OP_ROUTE_DELETE, 0, 3, FAMILY_IPV4, 16, hop_target(1), 20);
  void'(raw_command(OP_ROUTE_DELETE, 2, head));
  head = beat_route(OP_ROUTE_DELETE, 0, 3, FAMILY_IPV4, 40, hop_target(1), 8);
  void'(raw_command(OP_ROUTE_DELETE, 2, head));
  head = beat_route(OP_ROUTE_DELETE, 0, 3, FAMILY_IPV6, 32, group_target(4096), 8);
  void'(raw_command(OP_ROUTE_DELETE, 2, head));
  wait_commands();
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);

  step("check order: opcode, then frame, then fields");
  head = beat_route(OP_ROUTE_ADD, 0, 3, FAMILY_IPV4, 40, hop_target(2), 0);
  void'(raw_command(OP_ROUTE_ADD, 1, head));
  void'(raw_command(8'h55, 2, head));
  wait_commands();

  step("unsupported in the route build");
  void'(raw_command(OP_ACL_INSERT, 4));
  void'(raw_command(OP_ACL_DELETE, 1));
  void'(raw_command(OP_ACL_COMMIT, 1));
  void'(raw_command(OP_ACL_DISCARD, 2));
  void'(raw_command(OP_COUNTER_READ, 1));
  wait_commands();

  step("ECMP member errors");
  void'(member_command(OP_MEMBER_REMOVE, 6, 1));
  void'(member_command(OP_MEMBER_REPLACE, 6, 1, 2));
  void'(member_command(OP_MEMBER_REMOVE, 5, 2));
  void'(member_command(OP_MEMBER_REPLACE, 5, 2, 3));
  void'(member_command(OP_MEMBER_ADD, 5, 2));
  void'(member_command(OP_MEMBER_REPLACE, 5, 1, 2));
  void'(member_command(OP_MEMBER_ADD, 5, 2));
  wait_commands();
  for (int member = 0; member < 128; member++)
    void'(member_command(OP_MEMBER_ADD, 7, 16'(1000 + member)));
  wait_commands();
  void'(member_command(OP_MEMBER_ADD, 7, 2000));
  void'(member_command(OP_MEMBER_ADD, 7, 1000));
  wait_commands();
  check_register(REG_ERR_LOG);
  check_register(REG_ERR_COUNT);
  check_register(REG_IRQ_STATUS);
  stop_feeder();
endtask

// Keys that reach every bucket of a group through one route
task automatic bucket_keys(logic [9:0] vrf, logic [127:0] prefix, int unsigned length,
                           output key_data_t bucket_key[BUCKET_COUNT]);
  bit found[BUCKET_COUNT];
  int unsigned left;
  left = BUCKET_COUNT;
  foreach (found[i]) found[i] = 0;
  while (left != 0) begin
    key_data_t key;
    logic [6:0] bucket;
    key = random_key(vrf, FAMILY_IPV4, address_in(FAMILY_IPV4, prefix, length));
    bucket = flow_bucket(key, model.hash_seed, model.hash_rotate);
    if (!found[bucket]) begin
      found[bucket] = 1;
      bucket_key[bucket] = key;
      left--;
    end
  end
endtask

task automatic sweep_buckets(string label, key_data_t bucket_key[BUCKET_COUNT]);
  for (int b = 0; b < BUCKET_COUNT; b++) keys[b%2].queue.push_back(bucket_key[b]);
  wait_keys();
  step($sformatf("bucket sweep %s", label));
endtask

// Next hops and ECMP groups
task automatic test_ecmp();
  key_data_t bucket_key[BUCKET_COUNT];
  logic [9:0] vrf;
  vrf = 10;

  step("member commands right after initialization");
  void'(member_command(OP_MEMBER_ADD, 1, 100));
  void'(write_bucket(2, 9, 101));
  void'(member_command(OP_MEMBER_REMOVE, 3, 100));
  void'(member_command(OP_MEMBER_REPLACE, 3, 100, 101));
  for (int hop = 100; hop < 140; hop++)
    void'(write_hop(16'(hop), {32'hEC00_0000 + hop, random.next()}));
  void'(barrier());
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(40, 0, 0, 0), group_target(1)));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(41, 0, 0, 0), group_target(2)));
  void'(add_route(vrf, FAMILY_IPV4, 8, ipv4(42, 0, 0, 0), group_target(77)));
  wait_commands();
  bucket_keys(vrf, ipv4(40, 0, 0, 0), 8, bucket_key);
  sweep_buckets("one member", bucket_key);

  step("member adds");
  for (int member = 1; member < 7; member++) begin
    void'(member_command(OP_MEMBER_ADD, 1, 16'(100 + member)));
    wait_commands();
    sweep_buckets($sformatf("%0d members", member + 1), bucket_key);
  end
  void'(member_command(OP_MEMBER_ADD, 1, 103));
  wait_commands();

  step("member removes and replaces");
  void'(member_command(OP_MEMBER_REMOVE, 1, 103));
  wait_commands();
  sweep_buckets("after remove", bucket_key);
  void'(member_command(OP_MEMBER_REMOVE, 1, 100));
  wait_commands();
  sweep_buckets("after remove of the first member", bucket_key);
  void'(member_command(OP_MEMBER_REPLACE, 1, 105, 120));
  wait_commands();
  sweep_buckets("after replace", bucket_key);
  void'(write_bucket(1, 77, 121));
  void'(write_bucket(1, 0, 122));
  wait_commands();
  sweep_buckets("after bucket writes", bucket_key);
  void'(member_command(OP_MEMBER_ADD, 1, 123));
  wait_commands();
  sweep_buckets("after add to uneven buckets", bucket_key);
  void'(member_command(OP_MEMBER_REMOVE, 1, 121));
  void'(member_command(OP_MEMBER_REMOVE, 1, 101));
  wait_commands();
  sweep_buckets("after two removes", bucket_key);

  step("hash seed and rotation");
  write_register(REG_HASH_SEED, 32'hDEAD_BEEF);
  write_register(REG_HASH_ROTATE, 32'd7);
  repeat (20) @(negedge clk);
  bucket_keys(vrf, ipv4(40, 0, 0, 0), 8, bucket_key);
  sweep_buckets("seeded and rotated", bucket_key);

  step("next-hop writes under lookups");
  start_feeder();
  feeder_focus = '{'{vrf, 0, 8, ipv4(40, 0, 0, 0)}, '{vrf, 0, 8, ipv4(41, 0, 0, 0)}};
  for (int i = 0; i < 40; i++)
    void'(write_hop(16'(100 + random.below(30)), {random.next(), random.next()}));
  for (int i = 0; i < 10; i++)
    void'(write_bucket(2, 7'(random.next()), 16'(100 + random.below(30))));
  wait_commands();
  stop_feeder();
  wait_keys();

  step("empty groups");
  bucket_keys(vrf, ipv4(42, 0, 0, 0), 8, bucket_key);
  sweep_buckets("group never populated", bucket_key);
  while (model.member_count[1] > 0) begin
    logic [15:0] members[$];
    model.member_list(1, members);
    void'(member_command(OP_MEMBER_REMOVE, 1, members[0]));
    wait_commands();
  end
  bucket_keys(vrf, ipv4(40, 0, 0, 0), 8, bucket_key);
  sweep_buckets("group emptied", bucket_key);
  void'(write_bucket(1, 5, 130));
  wait_commands();
  sweep_buckets("bucket write to an emptied group", bucket_key);
  write_register(REG_HASH_SEED, 32'h0);
  write_register(REG_HASH_ROTATE, 32'h0);
endtask

// Barrier ordering and completion backpressure
task automatic test_barrier();
  logic [15:0] first;
  longint accepted;
  void'(write_hop(1, 64'h1));
  wait_commands();

  step("barrier between engines");
  for (int round = 0; round < 10; round++) begin
    void'(add_route(12, FAMILY_IPV4, 16, ipv4(10, round, 0, 0), hop_target(1)));
    void'(write_hop(2, 64'(round)));
    void'(member_command(OP_MEMBER_ADD, 9, 16'(round)));
    void'(barrier());
    void'(write_hop(3, 64'(round)));
    void'(delete_route(12, FAMILY_IPV4, 16, ipv4(10, round, 0, 0)));
    void'(barrier());
    void'(barrier());
  end
  wait_commands();

  step("completion queue full");
  completions.paused = 1;
  accepted = commands.beats_sent;
  for (int i = 0; i < 60; i++) void'(write_hop(16'(200 + i), 64'(i)));
  repeat (3000) @(negedge clk);
  model.check(
      commands.beats_sent - accepted < 120, $sformatf(
      "command port stops with completions held: %0d beats accepted", commands.beats_sent - accepted
      ));
  model.check(model.outstanding.size() != 0, "commands wait while completions are held");
  completions.paused = 0;
  wait_commands();

  step("completion backpressure");
  completions.set_backpressure(30, 10, 400);
  for (int i = 0; i < 80; i++) begin
    case (random.below(
        4
    ))
      0:
      void'(add_route(
          12, FAMILY_IPV4, 24, ipv4(11, random.below(4), random.below(256), 0), hop_target(1)
      ));
      1: void'(write_hop(16'(random.below(64)), {random.next(), random.next()}));
      2: void'(member_command(OP_MEMBER_ADD, 10, 16'(random.below(64))));
      default: void'(barrier());
    endcase
  end
  wait_commands();
  completions.set_backpressure(100, 0, 0);
endtask

// Stand in the cycle before the units leave reset, just after its falling edge
// Called right after release_reset. A key or command queued here is offered
// from cycle RESET_STAGES on, because the drivers act on the next falling edge.
task automatic wait_before_open();
  repeat (gr_pkg::RESET_STAGES - 1) @(negedge clk);
  #1;
endtask

// Offer a register write and read in cycle RESET_STAGES and check that both
// are taken in that cycle
task automatic access_at_open(logic [31:0] seed_value, logic [11:0] read_address,
                              logic [31:0] read_expected, string what);
  int unsigned waited;
  bit address_done;
  bit data_done;
  bit read_done;
  bit response_done;
  bit read_data_done;
  @(negedge clk);
  #1;
  model.check(!rst && reset_since_fall == gr_pkg::RESET_STAGES, $sformatf(
              "%s stimulus: accesses offered in cycle %0d after rst fell", what, reset_since_fall));
  model.check(key_if[0].tvalid && key_if[1].tvalid && command_if.tvalid, $sformatf(
              "%s stimulus: keys and command offered in the first cycle out of reset", what));

  // Drive both channels of the write and the read at once
  registers.vif.awaddr = REG_HASH_SEED;
  registers.vif.awvalid = 1;
  registers.vif.wdata = seed_value;
  registers.vif.wstrb = 4'hF;
  registers.vif.wvalid = 1;
  registers.vif.araddr = read_address;
  registers.vif.arvalid = 1;
  registers.vif.bready = 1;
  registers.vif.rready = 1;
  address_done = 0;
  data_done = 0;
  read_done = 0;
  response_done = 0;
  read_data_done = 0;
  waited = 0;
  while (!(response_done && read_data_done) && waited < 64) begin
    @(negedge clk);
    waited++;
    if (registers.vif.aw_fire && registers.vif.awvalid) begin
      model.check(waited == 1, $sformatf("%s: write address taken in cycle %0d, expected %0d",
                                         what, gr_pkg::RESET_STAGES + waited - 1,
                                         gr_pkg::RESET_STAGES));
      registers.vif.awvalid = 0;
      address_done = 1;
    end
    if (registers.vif.w_fire && registers.vif.wvalid) begin
      model.check(waited == 1, $sformatf("%s: write data taken in cycle %0d, expected %0d", what,
                                         gr_pkg::RESET_STAGES + waited - 1, gr_pkg::RESET_STAGES));
      registers.vif.wvalid = 0;
      data_done = 1;
    end
    if (registers.vif.ar_fire && registers.vif.arvalid) begin
      model.check(waited == 1, $sformatf("%s: read address taken in cycle %0d, expected %0d",
                                         what, gr_pkg::RESET_STAGES + waited - 1,
                                         gr_pkg::RESET_STAGES));
      registers.vif.arvalid = 0;
      read_done = 1;
    end
    if (registers.vif.b_fire && !response_done) begin
      model.check(address_done && data_done && registers.vif.bresp_q == RESP_OKAY, $sformatf(
                  "%s: HASH_SEED write response %0d", what, registers.vif.bresp_q));
      registers.vif.bready = 0;
      response_done = 1;
    end
    if (registers.vif.r_fire && !read_data_done) begin
      model.check(read_done && registers.vif.rdata_q == read_expected &&
                      registers.vif.rresp_q == RESP_OKAY, $sformatf(
                  "%s: read of %03h seen %08h resp %0d, expected %08h",
                  what,
                  read_address,
                  registers.vif.rdata_q,
                  registers.vif.rresp_q,
                  read_expected
                  ));
      registers.vif.rready = 0;
      read_data_done = 1;
    end
  end
  model.check(response_done && read_data_done, $sformatf(
              "%s: register accesses answered within 64 cycles", what));
  registers.idle();
endtask

// Tell whether the command of one tag has been taken and not yet completed
function automatic bit command_in_flight(logic [15:0] tag);
  foreach (model.outstanding[i]) if (model.outstanding[i].tag == tag) return 1;
  return 0;
endfunction

// Wait until one command has been taken, so that reset can meet it in flight
task automatic wait_taken(logic [15:0] tag, string what);
  longint start;
  start = cycle;
  while (!command_in_flight(tag) && cycle - start < 20000) @(negedge clk);
  model.check(command_in_flight(tag), $sformatf(
              "%s stimulus: command %04h not taken within 20000 cycles", what, tag));
endtask

// Check that keys on both lanes and the given command are in flight
function automatic void check_in_flight(logic [15:0] tag, string what);
  step($sformatf("%s: %0d and %0d keys and %0d commands in flight, command %04h among them %0d",
                 what, model.lane_queue[0].size(), model.lane_queue[1].size(),
                 model.outstanding.size(), tag, command_in_flight(tag)));
  model.check(model.lane_queue[0].size() != 0 && model.lane_queue[1].size() != 0 &&
                  command_in_flight(tag), $sformatf(
              "%s stimulus: keys on both lanes and command %04h in flight as reset rises", what, tag
              ));
endfunction

// Check the cycle in which the key and command ports first open after reset
// Waits up to the 6,500-cycle bound and a margin, so a port that never opens
// fails here rather than at the watchdog.
task automatic check_init_time(string what);
  string port[3] = '{"key0_tready", "key1_tready", "cmd_tready"};
  while (!rst && cycles_since_fall < 8000 &&
         (first_open[0] < 0 || first_open[1] < 0 || first_open[2] < 0))
    @(negedge clk);
  for (int p = 0; p < 3; p++) begin
    longint expected;
    expected = INIT_OPEN[p] + gr_pkg::RESET_STAGES;
    step($sformatf("%s: %s first high in cycle %0d after rst fell, expected %0d", what, port[p],
                   first_open[p], expected));
    model.check(first_open[p] == expected, $sformatf(
                "%s: %s first high in cycle %0d after rst fell, expected %0d",
                what,
                port[p],
                first_open[p],
                expected
                ));
  end
endtask

// Reset alone and in traffic, one cycle long and longer, and accesses in the
// first cycle out of reset
task automatic test_reset();
  logic [31:0] value;
  logic [1:0] resp;
  for (int round = 0; round < 4; round++) begin
    bit traffic;
    int unsigned length;
    longint checks_before;
    logic [15:0] tag;
    traffic = round == 1 || round == 2;
    length = round < 2 ? 1 : 2 + random.below(7);
    if (traffic) begin
      step($sformatf("traffic ahead of reset %0d", round));
      void'(write_hop(1, 64'h1234));
      void'(add_route(2, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
      void'(member_command(OP_MEMBER_ADD, 3, 1));
      for (int i = 0; i < 30; i++)
      void'(add_route(2, FAMILY_IPV4, 24, ipv4(10, 0, i, 0), hop_target(1)));
      results[0].set_backpressure(70, 5, 100);
      start_feeder();
      repeat (500 + random.below(3000)) @(negedge clk);

      // Send one more route add and raise reset just after it is taken
      tag = add_route(2, FAMILY_IPV4, 24, ipv4(10, 1, round, 0), hop_target(1));
      wait_taken(tag, $sformatf("reset %0d", round));
      stop_feeder();
    end else begin
      step($sformatf("idle ahead of reset %0d", round));
      wait_commands();
      wait_keys();
    end

    if (traffic) step($sformatf("reset of %0d cycles with keys and commands in flight", length));
    else step($sformatf("reset of %0d cycles alone", length));
    @(negedge clk);
    if (traffic) check_in_flight(tag, $sformatf("reset %0d", round));
    else
      model.check(model.idle(), $sformatf("reset %0d stimulus: nothing in flight", round));
    checks_before = reset_closed_checks;
    raise_reset();
    installed.delete();
    repeat (length) @(negedge clk);
    release_reset();
    results[0].set_backpressure(100, 0, 0);

    // Offer keys, a command and register accesses in the first cycle out of reset
    wait_before_open();
    keys[0].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, 1, 1)));
    keys[1].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, 2, 1)));
    void'(write_hop(1, 64'h5678 + 64'(round)));
    access_at_open(32'h1357_0000 + 32'(round), REG_ID, ID_VALUE, $sformatf("reset %0d", round));
    model.check(reset_closed_checks - checks_before == length + gr_pkg::RESET_STAGES, $sformatf(
                "reset %0d: ports checked closed in %0d cycles, expected %0d",
                round,
                reset_closed_checks - checks_before,
                length + gr_pkg::RESET_STAGES
                ));
    registers.read(REG_STATUS, value, resp);
    model.check(!value[0] && resp == RESP_OKAY, $sformatf(
                "STATUS during initialization: seen %08h resp %0d", value, resp));
    model.check(keys[0].busy() && keys[1].busy() && commands.busy(),
                "key and command held during initialization");
    check_init_time($sformatf("reset %0d", round));
    wait_ready();
    wait_commands();
    wait_keys();

    step("after reset: tables empty except the new route");
    void'(add_route(2, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), hop_target(1)));
    wait_commands();
    for (int i = 0; i < 100; i++) begin
      keys[0].queue.push_back(random_key(2, FAMILY_IPV4, ipv4(10, 0, i, 1)));
      keys[1].queue.push_back(any_key());
    end
    wait_keys();
    check_register(REG_ERR_COUNT);
    check_register(REG_IRQ_ENABLE);
    check_register(REG_HASH_SEED);
  end
endtask

// Random mix with backpressure on every output
task automatic test_random();
  int unsigned count;
  if (!$value$plusargs("commands=%d", count)) count = 600;
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  for (int group = 0; group < 4; group++)
    void'(member_command(OP_MEMBER_ADD, 12'(group), 16'(group)));
  void'(barrier());
  wait_commands();
  results[0].set_backpressure(75, 3, 300);
  results[1].set_backpressure(60, 1, 1000);
  completions.set_backpressure(70, 5, 200);
  keys[0].set_rate(90, 0, 0);
  keys[1].set_rate(100, 30, 20);
  commands.valid_percent = 80;
  start_feeder();
  for (int i = 0; i < count; i++) begin
    int unsigned choice;
    logic [9:0] vrf;
    logic family;
    int unsigned length;
    logic [127:0] prefix;
    choice = random.below(100);
    vrf = 10'(random.below(4));
    family = random.percent(40);
    length = family ? 16 + random.below(49) : 8 + random.below(25);
    if (random.percent(3)) length = 0;
    if (family == FAMILY_IPV6 && random.percent(5)) length = 128;
    prefix = address_in(
        family,
        family ? {16'h2001, 16'(random.below(
            4
        )), 96'd0} : ipv4(
            10, random.below(4), 0, 0
        ),
        family ? 32 : 16
    );
    if (choice < 45)
      void'(add_route(
          vrf,
          family,
          length,
          prefix,
          random.percent(
              15
          ) ? group_target(
              random.below(4)
          ) : hop_target(
              random.below(64))
      ));
    else if (choice < 75 && installed.size() != 0) begin
      route_t route;
      route = installed[random.below(installed.size())];
      void'(delete_route(route.vrf, route.family, route.length, route.prefix));
    end else if (choice < 80) void'(delete_route(vrf, family, length, prefix));
    else if (choice < 85) void'(write_hop(16'(random.below(64)), {random.next(), random.next()}));
    else if (choice < 92)
      void'(member_command(
          8'(OP_MEMBER_ADD + random.below(
              3
          )),
          12'(random.below(
              4
          )),
          16'(random.below(
              64
          )),
          16'(random.below(
              64))
      ));
    else if (choice < 94)
      void'(write_bucket(12'(random.below(4)), 7'(random.next()), 16'(random.below(64))));
    else if (choice < 97) void'(barrier());
    else void'(raw_command(8'(random.below(256)), 1 + random.below(3)));
    throttle_commands(32, 16);
    if (i % 100 == 99) step($sformatf("%0d random commands queued", i + 1));
  end
  wait_commands();
  stop_feeder();
endtask

// Install a route list and its groups through commands
task automatic load_by_command(string routes_path, output int unsigned loaded);
  int file;
  string line;
  int unsigned vrf, family, length, ecmp, index, group, hop;
  logic [127:0] prefix;
  bit hop_seen[int unsigned];
  loaded = 0;
  file   = $fopen(routes_path, "r");
  if (file == 0) begin
    model.check(0, {"cannot open ", routes_path});
    return;
  end
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%d %d %h %d %d %d", vrf, family, prefix, length, ecmp, index) != 6) continue;
    if (!ecmp[0] && !hop_seen.exists(index)) begin
      hop_seen[index] = 1;
      void'(write_hop(16'(index), {random.next(), random.next()}));
    end
    void'(add_route(10'(vrf), family[0], length, prefix, '{ecmp: ecmp[0], index: 16'(index)}));
    loaded++;
    throttle_commands(64, 32);
  end
  $fclose(file);

  // Group members, with data for each member
  file = $fopen({routes_path.substr(0, routes_path.len() - 8), ".groups"}, "r");
  if (file != 0) begin
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", group, hop) != 2) continue;
      if (!hop_seen.exists(hop)) begin
        hop_seen[hop] = 1;
        void'(write_hop(16'(hop), {random.next(), random.next()}));
      end
      void'(member_command(OP_MEMBER_ADD, 12'(group), 16'(hop)));
      throttle_commands(64, 32);
    end
    $fclose(file);
  end
endtask

// Queue one command of a churn trace, with the covering route the trace gives
function automatic bit churn_command(int file);
  string line;
  int unsigned opcode, vrf, family, length, ecmp, index, covering_length, no_change;
  logic [127:0] prefix;
  int unsigned first_beat;
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(
            line,
            "%h %d %d %h %d %d %d %d %d",
            opcode,
            vrf,
            family,
            prefix,
            length,
            ecmp,
            index,
            covering_length,
            no_change
        ) != 9)
      continue;
    if (8'(opcode) == OP_ROUTE_ADD)
      void'(add_route(10'(vrf), family[0], length, prefix, '{ecmp: ecmp[0], index: 16'(index)}));
    else begin
      model.check(plan.delete_finds_nothing(10'(vrf), family[0], prefix, length) == no_change[0],
                  "stimulus: churn trace no-change flag agrees with the model");
      first_beat = commands.beats.size();
      void'(commands.route_delete(
          10'(vrf),
          family[0],
          length,
          prefix,
          '{ecmp: ecmp[0], index: 16'(index)},
          covering_length
      ));
      feed_plan(first_beat);
    end
    return 1;
  end
  return 0;
endfunction

// Measured targets: two keys per clock while commands run, and command time
task automatic test_perf();
  int unsigned key_count;
  int unsigned churn_count;
  int unsigned load_count;
  longint start;
  longint finish;
  longint churn_start;
  string table_path;
  string churn_path;
  int churn_file;
  if (!$value$plusargs("keys=%d", key_count)) key_count = 200000;
  if (!$value$plusargs("churn=%d", churn_count)) churn_count = 400;
  if (!$value$plusargs("load=%d", load_count)) load_count = 1500;
  if (!$value$plusargs("table=%s", table_path)) table_path = "";
  if (!$value$plusargs("churn_file=%s", churn_path)) churn_path = "";

  step("loading the table by command");
  start = cycle;
  if (table_path != "") load_by_command(table_path, load_count);
  else begin
    for (int hop = 0; hop < 256; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
    void'(barrier());
    for (int i = 0; i < load_count; i++) begin
      logic family;
      int unsigned length;
      family = random.percent(30);
      length = family ? (random.percent(50) ? 48 : 32 + random.below(17)) :
          (random.percent(60) ? 24 : 16 + random.below(9));
      if (random.percent(5)) length = family ? 64 + random.below(65) : 25 + random.below(8);
      void'(add_route(
          10'(random.below(
              16
          )),
          family,
          length,
          address_in(
              family, family ? {16'h2001, 112'd0} : '0, family ? 16 : 0
          ),
          hop_target(
              random.below(256))
      ));
      throttle_commands(64, 32);
    end
  end
  wait_commands(20000000);
  finish = cycle;
  $display("measured table load: %0d routes by command in %0d cycles (make perf)", load_count,
           finish - start);

  step("churn with both lanes at two keys per clock");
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
  churn_start = cycle;
  if (churn_path != "") begin
    churn_file = $fopen(churn_path, "r");
    if (churn_file == 0) model.check(0, {"cannot open ", churn_path});
    churn_count = 0;
    while (churn_file != 0 && churn_command(
        churn_file
    )) begin
      churn_count++;
      throttle_commands(64, 32);
    end
    if (churn_file != 0) $fclose(churn_file);
  end else begin
    for (int i = 0; i < churn_count; i++) begin
      logic family;
      int unsigned length;
      route_t route;
      family = random.percent(30);
      length = family ? 32 + random.below(17) : 16 + random.below(9);
      route  = installed[random.below(installed.size())];
      if (route.family ? route.length >= 32 && route.length <= 48 :
                         route.length >= 16 && route.length <= 24)
        void'(delete_route(route.vrf, route.family, route.length, route.prefix));
      else
        void'(add_route(
            10'(random.below(
                16
            )),
            family,
            length,
            address_in(
                family, family ? {16'h2001, 112'd0} : '0, family ? 16 : 0
            ),
            hop_target(
                random.below(256))
        ));
      throttle_commands(64, 32);
    end
  end
  wait_commands(20000000);
  finish = cycle;
  $display(
      "measured route command time over %0d churn commands: %0d cycles each, target 960 (make perf)",
      churn_count, (finish - churn_start) / longint'(churn_count));
  model.check((finish - churn_start) / longint'(churn_count) <= 960,
              "average route command time within 960 cycles");
  wait_keys(2000000);
  count_bubbles = 0;
  $display(
      "measured key port bubbles over %0d keys at two per clock: lane 0 %0d, lane 1 %0d, target 0 (make perf)",
      key_count, key_bubbles[0], key_bubbles[1]);
  model.check(key_bubbles[0] == 0 && key_bubbles[1] == 0, "no bubble at two keys per clock");
endtask

// Probe keys after every command has completed, so each answer is certain
task automatic probe(logic [9:0] vrf, logic family, logic [127:0] address);
  keys[0].queue.push_back(random_key(vrf, family, address));
  wait_keys();
endtask

// Short directed route cases, one change at a time
task automatic test_smoke();
  logic [9:0] vrf;
  vrf = 4;
  for (int hop = 1; hop < 8; hop++) void'(write_hop(16'(hop), 64'h5000 + 64'(hop)));
  void'(barrier());
  wait_commands();

  step("one /16");
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(1)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 255, 255));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 2, 0, 1));

  step("a /24 below it");
  void'(add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 7, 0), hop_target(2)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 255, 255));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 0, 0));

  step("delete the /24");
  void'(delete_route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 7, 0)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));

  step("delete the /16");
  void'(delete_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));

  step("a /24 alone, then a /16 above it");
  void'(add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 1, 7, 0), hop_target(3)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), hop_target(4)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));

  step("an IPv6 /32");
  void'(add_route(vrf, FAMILY_IPV6, 32, {32'h2001_0db8, 96'd0}, hop_target(5)));
  wait_commands();
  probe(vrf, FAMILY_IPV6, {32'h2001_0db8, 96'd1});
  probe(vrf, FAMILY_IPV6, {32'h2001_0dbb, 96'd1});
  probe(vrf, FAMILY_IPV6, {32'h2001_0db9, 96'd1});

  step("the VRF default");
  void'(add_route(vrf, FAMILY_IPV4, 0, 0, hop_target(6)));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(192, 168, 1, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 7, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));
  void'(delete_route(vrf, FAMILY_IPV4, 0, 0));
  wait_commands();
  probe(vrf, FAMILY_IPV4, ipv4(192, 168, 1, 1));
  probe(vrf, FAMILY_IPV4, ipv4(10, 1, 8, 1));
endtask

// Growing table with every route probed after each batch
task automatic test_fill();
  int unsigned count;
  int unsigned batch;
  if (!$value$plusargs("routes_count=%d", count)) count = 400;
  batch = 50;
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  void'(barrier());
  for (int i = 0; i < count; i++) begin
    logic family;
    int unsigned length;
    family = random.percent(30);
    length = family ? 32 + random.below(17) : 16 + random.below(9);
    void'(add_route(
        1,
        family,
        length,
        address_in(
            family, family ? {16'h2001, 112'd0} : '0, family ? 16 : 0
        ),
        hop_target(
            random.below(64))
    ));
    throttle_commands(16, 8);
    if (i % batch == batch - 1 || i == count - 1) begin
      int unsigned failed_before;
      wait_commands();
      failed_before = model.failed;
      foreach (installed[j]) begin
        keys[j%2].queue.push_back(random_key(
                                  installed[j].vrf, installed[j].family, installed[j].prefix));
        if (keys[0].queue.size() > 256) wait_keys();
      end
      wait_keys();
      step($sformatf(
           "%0d routes installed, %0d failed probes", installed.size(), model.failed - failed_before
           ));
    end
  end
endtask

// Command file sent one command at a time, then every route probed
task automatic test_replay();
  string churn_path;
  int churn_file;
  int unsigned sent;
  if (!$value$plusargs("churn_file=%s", churn_path)) churn_path = "";
  churn_file = $fopen(churn_path, "r");
  if (churn_file == 0) begin
    model.check(0, {"cannot open ", churn_path});
    return;
  end
  for (int hop = 0; hop < 256; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  wait_commands();
  sent = 0;
  while (churn_command(
      churn_file
  )) begin
    sent++;
    wait_commands();
  end
  $fclose(churn_file);
  step($sformatf("%0d commands replayed", sent));
  foreach (installed[j]) begin
    keys[0].queue.push_back(random_key(installed[j].vrf, installed[j].family, installed[j].prefix));
    keys[1].queue.push_back(key_near(installed[j]));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();
  step($sformatf("%0d routes probed", installed.size()));
endtask

// Level-0 fan-out: 28 routes under 27 first bytes, added one at a time
task automatic test_fanout();
  fanout_route_t routes[$] = '{
      '{32'h8b490000, 16, 12},
      '{32'hb6fb8000, 19, 46},
      '{32'h940c8000, 18, 0},
      '{32'h44700000, 16, 7},
      '{32'h0cf3fc00, 22, 26},
      '{32'h2b661c00, 22, 24},
      '{32'h52c60000, 19, 58},
      '{32'hf7092800, 21, 26},
      '{32'hb0a5f600, 23, 60},
      '{32'hb9d4a800, 21, 49},
      '{32'he9c0b200, 23, 55},
      '{32'h38964000, 18, 56},
      '{32'h238ac300, 24, 0},
      '{32'h242e7000, 20, 38},
      '{32'h700d1000, 21, 52},
      '{32'h3c0d0000, 17, 30},
      '{32'h403df000, 20, 35},
      '{32'hb774f700, 24, 2},
      '{32'h0f3e0000, 17, 54},
      '{32'h1bdf3000, 20, 30},
      '{32'h6c034800, 23, 27},
      '{32'hc0773400, 23, 23},
      '{32'hebc48000, 21, 50},
      '{32'h37e3c000, 18, 18},
      '{32'h8e65e000, 19, 45},
      '{32'h5c26f300, 24, 26},
      '{32'hddad3000, 23, 36},
      '{32'hf7720000, 17, 44}
  };
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  wait_commands();
  foreach (routes[i]) begin
    void'(add_route(
        1, FAMILY_IPV4, routes[i].length, {96'd0, routes[i].prefix}, hop_target(routes[i].hop)
    ));
    wait_commands();
  end
  step("routes added");
  foreach (installed[i]) begin
    keys[0].queue.push_back(random_key(installed[i].vrf, installed[i].family, installed[i].prefix));
    keys[1].queue.push_back(key_near(installed[i]));
  end
  wait_keys();
  step("every route probed");
endtask

// Time one queued command from its first beat to its completion
task automatic time_command(string label, logic [15:0] tag);
  longint first_beat;
  longint done;
  first_beat = -1;
  done = -1;
  while (done < 0) begin
    @(negedge clk);
    if (first_beat < 0 && command_if.fire) first_beat = cycle;
    if (first_beat >= 0 && completion_if.fire && completion_if.fire_data[15:0] == tag) done = cycle;
    if (first_beat >= 0 && cycle - first_beat > 100000) begin
      model.check(0, $sformatf("%s: no completion for tag %04h after 100000 cycles", label, tag));
      return;
    end
  end
  dense_times.push_back(done - first_beat);
  $display("measured command time, %s: %0d cycles, limit 960 (make test)", label, done - first_beat);
  model.check(done - first_beat <= 960, $sformatf(
              "%s: expected a command time of at most 960 cycles, seen %0d", label,
              done - first_beat));
endtask

// Check that a level holds at least one run block of 256 words
task automatic check_dense_level(int unsigned level);
  logic [31:0] value;
  logic [ 1:0] resp;
  registers.read(REG_NODE_USED + 12'(8 * level + 4), value, resp);
  step($sformatf("RUN_USED[%0d] reads %0d words", level, value));
  model.check(resp == RESP_OKAY && value >= 256, $sformatf(
              "RUN_USED[%0d] with a node of 256 runs: expected at least 256 words OKAY, seen %0d resp %0d",
              level, value, resp));
endtask

// Single changes into a dense node of 256 runs, with lookups streaming
task automatic test_dense();
  logic [9:0] vrf;
  logic [127:0] ipv4_node;
  logic [127:0] ipv6_node;
  longint total;
  vrf = 9;
  ipv4_node = ipv4(10, 9, 0, 0);
  ipv6_node = {16'h2001, 16'h0db8, 8'haa, 88'd0};
  for (int hop = 1; hop < 16; hop++)
    void'(write_hop(16'(hop), {32'hD0E5_0000 + hop, random.next()}));
  void'(barrier());
  wait_commands();
  results[0].set_backpressure(90, 2, 50);
  results[1].set_backpressure(90, 2, 50);
  completions.set_backpressure(100, 0, 0);
  feeder_focus = '{
      '{vrf, FAMILY_IPV4, 16, ipv4_node},
      '{vrf, FAMILY_IPV4, 20, ipv4(10, 9, 32, 0)},
      '{vrf, FAMILY_IPV4, 24, ipv4(10, 9, 77, 0)},
      '{vrf, FAMILY_IPV4, 24, ipv4(10, 9, 40, 0)},
      '{vrf, FAMILY_IPV6, 40, ipv6_node},
      '{vrf, FAMILY_IPV6, 44, ipv6_node | {40'd0, 8'h30, 80'd0}},
      '{vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h4d, 80'd0}},
      '{vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h38, 80'd0}}
  };
  start_feeder();

  step("IPv4 /16 with 256 /24s of alternating next hops");
  void'(add_route(vrf, FAMILY_IPV4, 16, ipv4_node, hop_target(3)));
  for (int entry = 0; entry < 256; entry++) begin
    void'(add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, entry, 0), hop_target(1 + entry % 2)));
    throttle_commands(64, 32);
  end
  wait_commands();
  check_dense_level(2);

  step("single IPv4 changes into the dense node");
  time_command("IPv4 /24 add replacing a target",
               add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 77, 0), hop_target(5)));
  time_command("IPv4 /24 add restoring the target",
               add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 77, 0), hop_target(2)));
  time_command("IPv4 /24 delete to the covering /16",
               delete_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 78, 0)));
  time_command("IPv4 /24 add back after the delete",
               add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 78, 0), hop_target(1)));
  time_command("IPv4 /20 add hidden by the /24s",
               add_route(vrf, FAMILY_IPV4, 20, ipv4(10, 9, 32, 0), hop_target(6)));
  time_command("IPv4 /24 delete to the covering /20",
               delete_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 40, 0)));
  time_command("IPv4 /20 delete of one entry",
               delete_route(vrf, FAMILY_IPV4, 20, ipv4(10, 9, 32, 0)));
  time_command("IPv4 /24 add back over the /20",
               add_route(vrf, FAMILY_IPV4, 24, ipv4(10, 9, 40, 0), hop_target(1)));
  time_command("IPv4 /20 add hidden again",
               add_route(vrf, FAMILY_IPV4, 20, ipv4(10, 9, 32, 0), hop_target(7)));
  time_command("IPv4 /20 delete of a hidden route",
               delete_route(vrf, FAMILY_IPV4, 20, ipv4(10, 9, 32, 0)));

  step("IPv6 /40 with 256 /48s of alternating next hops");
  void'(add_route(vrf, FAMILY_IPV6, 40, ipv6_node, hop_target(4)));
  for (int entry = 0; entry < 256; entry++) begin
    void'(add_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'(entry), 80'd0},
                    hop_target(1 + entry % 2)));
    throttle_commands(64, 32);
  end
  wait_commands();
  check_dense_level(5);

  step("single IPv6 changes into the dense node");
  time_command("IPv6 /48 add replacing a target",
               add_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h4d, 80'd0}, hop_target(5)));
  time_command("IPv6 /48 add restoring the target",
               add_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h4d, 80'd0}, hop_target(2)));
  time_command("IPv6 /48 delete to the covering /40",
               delete_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h4e, 80'd0}));
  time_command("IPv6 /48 add back after the delete",
               add_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h4e, 80'd0}, hop_target(1)));
  time_command("IPv6 /44 add hidden by the /48s",
               add_route(vrf, FAMILY_IPV6, 44, ipv6_node | {40'd0, 8'h30, 80'd0}, hop_target(6)));
  time_command("IPv6 /48 delete to the covering /44",
               delete_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h38, 80'd0}));
  time_command("IPv6 /44 delete of one entry",
               delete_route(vrf, FAMILY_IPV6, 44, ipv6_node | {40'd0, 8'h30, 80'd0}));
  time_command("IPv6 /48 add back over the /44",
               add_route(vrf, FAMILY_IPV6, 48, ipv6_node | {40'd0, 8'h38, 80'd0}, hop_target(1)));
  time_command("IPv6 /44 add hidden again",
               add_route(vrf, FAMILY_IPV6, 44, ipv6_node | {40'd0, 8'h30, 80'd0}, hop_target(7)));
  time_command("IPv6 /44 delete of a hidden route",
               delete_route(vrf, FAMILY_IPV6, 44, ipv6_node | {40'd0, 8'h30, 80'd0}));

  // Report the average
  total = 0;
  foreach (dense_times[i]) total += dense_times[i];
  if (dense_times.size() != 0)
    $display("measured command time into a dense node: %0d cycles average over %0d commands %s",
             total / longint'(dense_times.size()), dense_times.size(), "(make test)");

  step("every route probed after the changes");
  stop_feeder();
  wait_keys();
  foreach (installed[i]) begin
    keys[i % 2].queue.push_back(key_near(installed[i]));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();
endtask

// Route tests of every variant
`GR_TEST("smoke", test_smoke())
`GR_TEST("lookup", test_lookup())
`GR_TEST("reset", test_reset())
`GR_TEST("random", test_random())

// Route tests that the route-ACL variant leaves out to keep its build short
`ifndef GR_TB_ACL
`GR_TEST("registers", test_registers())
`GR_TEST("fill", test_fill())
`GR_TEST("replay", test_replay())
`GR_TEST("fanout", test_fanout())
`GR_TEST("dense", test_dense())
`GR_TEST("route", test_route())
`GR_TEST("errors", test_errors())
`GR_TEST("ecmp", test_ecmp())
`GR_TEST("barrier", test_barrier())
`GR_TEST("perf", test_perf())
`endif
