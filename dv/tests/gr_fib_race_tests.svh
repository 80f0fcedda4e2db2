// ECMP member race and port watch

// Keys, results, command beats and register writes seen at the ports
typedef struct {
  key_data_t key;
  longint    cycle;
} watched_key_t;

typedef struct {
  result_data_t data;
  longint       cycle;
} watched_result_t;

typedef struct {
  longint taken;
  longint answered;
} watched_write_t;

watched_key_t watched_keys[2][$];
watched_result_t watched_results[2][$];
watched_write_t watched_writes[$];
longint watched_issue[logic [15:0]];
longint watched_done[logic [15:0]];
bit port_watch_on;
bit watch_beat_first = 1;
bit watch_address_taken;
bit watch_data_taken;

// Record port events on the rising edge, with the cycle numbers of the model
always @(posedge clk) begin
  if (rst) begin
    watch_beat_first = 1;
    watch_address_taken = 0;
    watch_data_taken = 0;
  end else if (port_watch_on) begin
    if (key_if[0].tvalid && key_if[0].tready) watched_keys[0].push_back('{key_if[0].tdata, cycle});
    if (key_if[1].tvalid && key_if[1].tready) watched_keys[1].push_back('{key_if[1].tdata, cycle});
    if (result_if[0].tvalid && result_if[0].tready)
      watched_results[0].push_back('{result_if[0].tdata, cycle});
    if (result_if[1].tvalid && result_if[1].tready)
      watched_results[1].push_back('{result_if[1].tdata, cycle});
    if (command_if.tvalid && command_if.tready) begin
      if (watch_beat_first) watched_issue[command_if.tdata[23:8]] = cycle;
      watch_beat_first = command_if.tlast;
    end
    if (completion_if.tvalid && completion_if.tready) watched_done[completion_if.tdata[15:0]] = cycle;
    if (axil_if.awvalid && axil_if.awready) watch_address_taken = 1;
    if (axil_if.wvalid && axil_if.wready) watch_data_taken = 1;
    if (watch_address_taken && watch_data_taken &&
        ((axil_if.awvalid && axil_if.awready) || (axil_if.wvalid && axil_if.wready)))
      watched_writes.push_back('{cycle, -1});
    if (axil_if.bvalid && axil_if.bready) begin
      watch_address_taken = 0;
      watch_data_taken = 0;
      if (watched_writes.size() != 0) watched_writes[watched_writes.size()-1].answered = cycle;
    end
  end
end

// Start watching with both lanes idle, so that keys and results pair up in order
task automatic watch_start();
  wait_keys();
  for (int lane = 0; lane < 2; lane++) begin
    watched_keys[lane].delete();
    watched_results[lane].delete();
  end
  watched_writes.delete();
  port_watch_on = 1;
endtask

task automatic watch_stop();
  wait_keys();
  port_watch_on = 0;
  for (int lane = 0; lane < 2; lane++)
    model.check(watched_keys[lane].size() == watched_results[lane].size(), $sformatf(
                "lane %0d: %0d keys watched, %0d results",
                lane,
                watched_keys[lane].size(),
                watched_results[lane].size()
                ));
endtask

// Result of a route to a next hop, to a group bucket, or a miss
function automatic result_fields_t route_result(key_data_t key, bit found, int unsigned length,
                                                bit ecmp, logic [11:0] group, logic [15:0] hop,
                                                logic [63:0] data);
  result_fields_t result;
  key_fields_t fields;
  fields = key_fields(key);
  result = '0;
  result.traffic_class = fields.priority_code;
  if (!found) return result;
  result.status = STATUS_HIT;
  result.default_route = length == 0;
  result.length = 8'(length);
  result.ecmp = ecmp;
  result.group = ecmp ? group : '0;
  result.next_hop = hop;
  result.data = data;
  return result;
endfunction

function automatic logic [63:0] port_hop_data(int unsigned hop);
  return {32'hC0DE_0000 + 32'(hop), 32'(hop) * 32'h9E37_79B9};
endfunction

// Write next hops first .. first + count - 1
task automatic port_hops(int unsigned first, int unsigned count);
  for (int hop = first; hop < first + count; hop++)
    void'(write_hop(16'(hop), port_hop_data(hop)));
  void'(barrier());
  wait_commands();
endtask

// ECMP guard race
// Each round adds one member to an empty group or removes its only member,
// while keys for the group run on both lanes at two per clock. After k changes
// the group is empty when k is even and holds next hop 500 + k / 2 when k is
// odd. Each add names a new hop, so a lookup that sees the new member count
// with the buckets left behind by the previous member shows up.
function automatic result_fields_t race_answer(key_data_t key, int unsigned state);
  return route_result(key, state % 2 == 1, 8, 1, 30, 16'(500 + state / 2),
                      port_hop_data(500 + state / 2));
endfunction

task automatic test_ecmp_race();
  localparam logic [9:0] RACE_VRF = 40;
  localparam logic [11:0] RACE_GROUP = 30;
  int stall_lane[6] = '{-1, -1, 1, 0, 0, 1};
  longint issue[$];
  longint done[$];
  int unsigned old_answers[2];
  int unsigned new_answers[2];
  port_hops(500, 3);
  void'(add_route(RACE_VRF, FAMILY_IPV4, 8, ipv4(50, 0, 0, 0), group_target(32'(RACE_GROUP))));
  wait_commands();
  watch_start();
  feeder_focus = '{'{RACE_VRF, FAMILY_IPV4, 8, ipv4(50, 0, 0, 0)}};
  feeder_focus_percent = 100;
  feeder_depth = 16;
  start_feeder();
  repeat (300) @(negedge clk);

  foreach (stall_lane[round]) begin
    logic [15:0] tag;
    logic [15:0] hop;
    string action;
    bit adding;
    adding = round % 2 == 0;
    hop = 16'(500 + round / 2);
    if (adding) action = $sformatf("add next hop %0d to the empty", hop);
    else action = $sformatf("remove next hop %0d as the last member of", hop);
    if (stall_lane[round] >= 0) action = {action, $sformatf(" group %0d, lane %0d stalled",
                                                            RACE_GROUP, stall_lane[round])};
    else action = {action, $sformatf(" group %0d", RACE_GROUP)};
    step($sformatf("round %0d: %s", round, action));
    if (stall_lane[round] >= 0) begin
      results[stall_lane[round]].paused = 1;
      repeat (200) @(negedge clk);
    end
    tag = member_command(adding ? OP_MEMBER_ADD : OP_MEMBER_REMOVE, RACE_GROUP, hop);
    wait_commands();
    if (stall_lane[round] >= 0) begin
      model.check(results[stall_lane[round]].vif.tvalid && !results[stall_lane[round]].vif.tready &&
                    !keys[stall_lane[round]].vif.tready,
                  $sformatf("round %0d: lane %0d not stalled with a full queue at the completion",
                            round, stall_lane[round]));
      repeat (400) @(negedge clk);
      results[stall_lane[round]].paused = 0;
    end
    issue.push_back(watched_issue[tag]);
    done.push_back(watched_done[tag]);
    step($sformatf("round %0d: command taken in cycle %0d, completion in cycle %0d", round,
                   watched_issue[tag], watched_done[tag]));
    repeat (300) @(negedge clk);
  end
  stop_feeder();
  watch_stop();
  feeder_focus.delete();
  feeder_focus_percent = 70;
  feeder_depth = 8;

  // Every result is the state before or after a change it overlaps
  for (int lane = 0; lane < 2; lane++) begin
    int youngest[$];
    old_answers[lane] = 0;
    new_answers[lane] = 0;

    // Find the two youngest keys of each change, which may wait in the intake buffer
    foreach (issue[k]) begin
      youngest.push_back(-1);
      foreach (watched_keys[lane][i]) if (watched_keys[lane][i].cycle < issue[k]) youngest[k] = i;
    end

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
      foreach (done[k]) if (done[k] <= accepted) state = k + 1;

      // A key that reaches the tables after the command arrives may see its change
      either = 0;
      if (state < done.size()) begin
        either = accepted + longint'(LOOKUP_LATENCY) > issue[state];
        if (i >= youngest[state] - 1 && watched_results[lane][i].cycle > issue[state]) either = 1;
      end
      answer[0] = race_answer(key, state);
      answer[1] = race_answer(key, state + 1);
      if (seen == answer[0] && either) old_answers[lane]++;
      else if (seen == answer[1] && either) new_answers[lane]++;
      model.check(seen == answer[0] || (either && seen == answer[1]), $sformatf(
                  "lane %0d key %s accepted %0d after %0d changes: expected %s%s, seen %s",
                  lane,
                  key_text(key),
                  accepted,
                  state,
                  result_text(answer[0]),
                  either ? {" or ", result_text(answer[1])} : "",
                  result_text(seen)
                  ));
    end
    step($sformatf("lane %0d: %0d results checked, %0d old and %0d new answers inside a change",
                   lane, watched_results[lane].size(), old_answers[lane], new_answers[lane]));
  end

  // Each lane took a key in every cycle around an unstalled change
  foreach (stall_lane[round]) begin
    for (int lane = 0; lane < 2; lane++) begin
      longint taken;
      if (stall_lane[round] == lane) continue;
      taken = 0;
      foreach (watched_keys[lane][i])
      if (watched_keys[lane][i].cycle >= issue[round] - 100 &&
          watched_keys[lane][i].cycle <= done[round])
        taken++;
      model.check(taken == done[round] - issue[round] + 101, $sformatf(
                  "round %0d lane %0d: %0d keys in the %0d cycles around the change",
                  round,
                  lane,
                  taken,
                  done[round] - issue[round] + 101
                  ));
    end
  end
  model.check(old_answers[0] + old_answers[1] != 0 && new_answers[0] + new_answers[1] != 0,
              "no result inside a change returned the old and the new answer");
endtask

`GR_TEST("ecmp_race", test_ecmp_race())
