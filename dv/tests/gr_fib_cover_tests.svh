// Short prefixes over loaded VRFs

logic [127:0] cover_v6_prefix = {16'h2000, 112'd0};
logic [127:0] cover_v4_prefix = {96'd0, 32'h0a00_0000};

// Load routes below 2001:db8::/29 or 10.0.0.0/8 by command
// Most routes get their own node at the deepest level, so the count of
// covered nodes grows with the count of routes.
task automatic load_below(logic [9:0] vrf, logic family, int unsigned count);
  for (int i = 0; i < count; i++) begin
    logic [127:0] prefix;
    int unsigned length;
    if (family == FAMILY_IPV6) begin
      prefix = {16'h2001, 16'h0db8 + 16'(random.below(8)), 8'(random.below(256)),
                8'(random.below(256)), 8'(random.below(256)), 72'd0};
      length = random.percent(80) ? 56 : 41 + random.below(24);
    end else begin
      prefix = ipv4(10, random.below(256), random.below(256), random.below(256));
      length = random.percent(80) ? 32 : 17 + random.below(16);
    end
    void'(add_route(vrf, family, length, prefix, hop_target(1 + random.below(60))));
    throttle_commands(64, 32);
  end

  // Add routes between the short prefix and the loaded ones
  if (family == FAMILY_IPV6) begin
    void'(add_route(vrf, family, 16, {16'h2001, 112'd0}, hop_target(61)));
    void'(add_route(vrf, family, 32, {32'h2001_0db9, 96'd0}, hop_target(62)));
  end else begin
    void'(add_route(vrf, family, 12, ipv4(10, 16, 0, 0), hop_target(61)));
    void'(add_route(vrf, family, 16, ipv4(10, 200, 0, 0), hop_target(62)));
  end
  wait_commands();
  step($sformatf("loaded %0d routes in VRF %0d family %0d", count, vrf, family));
endtask

// Sum of NODE_USED over every level
task automatic nodes_used(output int unsigned total);
  logic [31:0] value;
  logic [ 1:0] resp;
  total = 0;
  for (int level = 0; level < 16; level++) begin
    registers.read(REG_NODE_USED + 12'(8 * level), value, resp);
    total += value;
  end
endtask

// Cycles from the first beat of a queued command to its completion
task automatic cover_time(string label, logic [15:0] tag);
  longint first_beat;
  longint done;
  first_beat = -1;
  done = -1;
  while (done < 0) begin
    @(negedge clk);
    if (first_beat < 0 && command_if.fire) first_beat = cycle;
    if (first_beat >= 0 && completion_if.fire && completion_if.fire_data[15:0] == tag) done = cycle;
    if (first_beat >= 0 && cycle - first_beat > 2000000) begin
      model.check(0, $sformatf("%s: no completion after 2000000 cycles", label));
      return;
    end
  end
  step($sformatf("%s: %0d cycles", label, done - first_beat));
endtask

// Probe every installed route of both families
task automatic probe_installed();
  foreach (installed[i]) begin
    keys[i % 2].queue.push_back(key_near(installed[i]));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();
  step($sformatf("%0d routes probed", installed.size()));
endtask

// Lookups near the loaded routes and the short prefix
function automatic void focus_on(logic [9:0] vrf, logic family);
  feeder_focus.delete();
  foreach (installed[i]) begin
    if (installed[i].vrf == vrf && installed[i].family == family && feeder_focus.size() < 400)
      feeder_focus.push_back(installed[i]);
  end
  feeder_focus.push_back('{vrf, family, family ? 3 : 8,
                           family ? cover_v6_prefix : cover_v4_prefix});
endfunction

// Add, replace and delete one short prefix with lookups running
task automatic short_prefix_cycle(logic [9:0] vrf, logic family);
  int unsigned length;
  int unsigned nodes_before;
  int unsigned nodes_after;
  logic [127:0] prefix;
  length = family ? 3 : 8;
  prefix = family ? cover_v6_prefix : cover_v4_prefix;
  wait_commands();
  nodes_used(nodes_before);
  step($sformatf("%0d nodes in use before the /%0d", nodes_before, length));

  cover_time($sformatf("add /%0d", length), add_route(vrf, family, length, prefix,
                                                        hop_target(63)));
  cover_time($sformatf("replace /%0d", length), add_route(vrf, family, length, prefix,
                                                            hop_target(62)));
  repeat (LOOKUP_LATENCY * 2) @(negedge clk);
  nodes_used(nodes_after);
  model.check(nodes_after <= nodes_before + 16 && nodes_after + 16 >= nodes_before, $sformatf(
              "nodes in use after the /%0d add: expected within 16 of %0d, seen %0d", length,
              nodes_before, nodes_after));
  cover_time($sformatf("delete /%0d", length), delete_route(vrf, family, length, prefix));
  wait_commands();
endtask

// IPv6 /3 over a loaded VRF
task automatic test_cover_v6();
  int unsigned count;
  if (!$value$plusargs("cover_routes=%d", count)) count = 2000;
  for (int hop = 1; hop < 64; hop++) void'(write_hop(16'(hop), {32'hC0FE_0000 + hop, 32'(hop)}));
  void'(barrier());
  load_below(5, FAMILY_IPV6, count);
  results[0].set_backpressure(90, 2, 50);
  results[1].set_backpressure(90, 2, 50);
  focus_on(5, FAMILY_IPV6);
  start_feeder();
  short_prefix_cycle(5, FAMILY_IPV6);

  step("default route underneath, then the /3 again");
  void'(add_route(5, FAMILY_IPV6, 0, '0, hop_target(7)));
  short_prefix_cycle(5, FAMILY_IPV6);
  stop_feeder();
  wait_keys();
  probe_installed();
endtask

// IPv4 /8 over a loaded VRF
task automatic test_cover_v4();
  int unsigned count;
  if (!$value$plusargs("cover_routes=%d", count)) count = 2000;
  for (int hop = 1; hop < 64; hop++) void'(write_hop(16'(hop), {32'hC0FE_0000 + hop, 32'(hop)}));
  void'(barrier());
  load_below(6, FAMILY_IPV4, count);
  results[0].set_backpressure(90, 2, 50);
  results[1].set_backpressure(90, 2, 50);
  focus_on(6, FAMILY_IPV4);
  start_feeder();
  short_prefix_cycle(6, FAMILY_IPV4);

  step("covering /7 added, then the /8 again");
  void'(add_route(6, FAMILY_IPV4, 7, ipv4(10, 0, 0, 0), hop_target(8)));
  short_prefix_cycle(6, FAMILY_IPV4);
  stop_feeder();
  wait_keys();
  probe_installed();
endtask

// Result ports stalled across several short-prefix commands
task automatic test_cover_stall();
  int unsigned count;
  longint start;
  if (!$value$plusargs("cover_routes=%d", count)) count = 800;
  for (int hop = 1; hop < 64; hop++) void'(write_hop(16'(hop), {32'hC0FE_0000 + hop, 32'(hop)}));
  void'(barrier());
  load_below(7, FAMILY_IPV4, count);
  load_below(7, FAMILY_IPV6, count);
  focus_on(7, FAMILY_IPV4);
  start_feeder();
  repeat (200) @(negedge clk);

  step("result ports stalled");
  results[0].paused = 1;
  results[1].paused = 1;
  start = cycle;
  void'(add_route(7, FAMILY_IPV4, 8, cover_v4_prefix, hop_target(40)));
  void'(add_route(7, FAMILY_IPV6, 3, cover_v6_prefix, hop_target(41)));
  void'(delete_route(7, FAMILY_IPV4, 8, cover_v4_prefix));
  void'(add_route(7, FAMILY_IPV4, 8, cover_v4_prefix, hop_target(42)));
  void'(delete_route(7, FAMILY_IPV6, 3, cover_v6_prefix));
  wait_commands(1000000);
  model.check(results[0].paused && results[1].paused && !result_if[0].tready &&
              !result_if[1].tready, "result ports still stalled when the commands completed");
  step($sformatf("five commands completed under the stall after %0d cycles", cycle - start));

  step("result ports released");
  results[0].paused = 0;
  results[1].paused = 0;
  repeat (2000) @(negedge clk);
  stop_feeder();
  wait_keys();
  probe_installed();
endtask

// Reset while the covered nodes of an /8 add are rewritten
task automatic test_cover_reset();
  int unsigned count;
  longint start;
  if (!$value$plusargs("cover_routes=%d", count)) count = 800;
  for (int hop = 1; hop < 64; hop++) void'(write_hop(16'(hop), {32'hC0FE_0000 + hop, 32'(hop)}));
  void'(barrier());
  load_below(8, FAMILY_IPV4, count);
  focus_on(8, FAMILY_IPV4);
  start_feeder();
  void'(add_route(8, FAMILY_IPV4, 8, cover_v4_prefix, hop_target(40)));

  // Time the reset by the first write in place
  start = cycle;
  while (!dut.u_build.u_ctrl.cover_changed_q && cycle - start < 200000) @(negedge clk);
  model.check(dut.u_build.u_ctrl.cover_changed_q, "the /8 add started its writes in place");
  repeat (random.below(50)) @(negedge clk);
  step("reset in the middle of the /8 add");
  stop_feeder();
  apply_reset(4 + random.below(4));
  installed.delete();
  feeder_focus.delete();
  wait_ready();

  step("tables empty after reset");
  for (int i = 0; i < 200; i++) begin
    keys[i % 2].queue.push_back(random_key(8, FAMILY_IPV4, ipv4(10, random.below(256),
                                                                   random.below(256), i)));
  end
  wait_keys();

  step("load and /8 add after reset");
  for (int hop = 1; hop < 64; hop++) void'(write_hop(16'(hop), {32'hBEEF_0000 + hop, 32'(hop)}));
  void'(barrier());
  load_below(8, FAMILY_IPV4, count / 4);
  focus_on(8, FAMILY_IPV4);
  start_feeder();
  short_prefix_cycle(8, FAMILY_IPV4);
  stop_feeder();
  wait_keys();
  probe_installed();
endtask

// Short-prefix tests
`GR_TEST("cover_v6", test_cover_v6())
`GR_TEST("cover_v4", test_cover_v4())
`GR_TEST("cover_stall", test_cover_stall())
`GR_TEST("cover_reset", test_cover_reset())
