// Worst-case churn tests

typedef struct {
  string        label;
  bit           add;
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
  int unsigned  hop;
} heavy_command_t;

localparam logic [9:0] HEAVY_VRF = 10'd100;
localparam int unsigned HEAVY_HOP = 4000;

bit service_on;
longint service_last_done;
longint service_worst;
string service_worst_label;
longint service_heavy_total;
int unsigned service_heavy_count;
longint service_route_count;
longint command_arrival[logic [15:0]];
string heavy_label[logic [15:0]];

function automatic logic [127:0] heavy_ipv6(int unsigned upper, int unsigned lower);
  return {16'h2001, 16'h0db8, 8'(upper), 8'(lower), 80'd0};
endfunction

function automatic heavy_command_t heavy_command(string label, bit add, logic family,
                                                 int unsigned length, logic [127:0] prefix,
                                                 int unsigned hop);
  heavy_command_t command;
  command.label = label;
  command.add = add;
  command.family = family;
  command.length = length;
  command.prefix = prefix;
  command.hop = hop;
  return command;
endfunction

// Changes that rewrite many covered nodes
// The /32 lies above 256 level-5 nodes and the IPv4 /16 above 256 level-3
// nodes. The shorter changes inside them cover 16 or 128 of those nodes.
function automatic void heavy_commands(ref heavy_command_t list[$]);
  list.delete();
  list.push_back(heavy_command("IPv6 /32 add over 256 level-5 nodes", 1, FAMILY_IPV6, 32,
                               heavy_ipv6(0, 0), 1));
  list.push_back(heavy_command("IPv6 /32 target change over 256 level-5 nodes", 1, FAMILY_IPV6,
                               32, heavy_ipv6(0, 0), 2));
  list.push_back(heavy_command("IPv6 /36 add over 16 level-5 nodes", 1, FAMILY_IPV6, 36,
                               heavy_ipv6(8'h30, 0), 3));
  list.push_back(heavy_command("IPv6 /33 add over 128 level-5 nodes", 1, FAMILY_IPV6, 33,
                               heavy_ipv6(8'h80, 0), 4));
  list.push_back(heavy_command("IPv6 /33 delete to the /32", 0, FAMILY_IPV6, 33,
                               heavy_ipv6(8'h80, 0), 0));
  list.push_back(heavy_command("IPv6 /36 delete to the /32", 0, FAMILY_IPV6, 36,
                               heavy_ipv6(8'h30, 0), 0));
  list.push_back(heavy_command("IPv6 /32 delete over 256 level-5 nodes", 0, FAMILY_IPV6, 32,
                               heavy_ipv6(0, 0), 0));
  list.push_back(heavy_command("IPv4 /16 add over 256 level-3 nodes", 1, FAMILY_IPV4, 16,
                               ipv4(10, 200, 0, 0), 5));
  list.push_back(heavy_command("IPv4 /20 add over 16 level-3 nodes", 1, FAMILY_IPV4, 20,
                               ipv4(10, 200, 64, 0), 6));
  list.push_back(heavy_command("IPv4 /16 target change over 256 level-3 nodes", 1, FAMILY_IPV4,
                               16, ipv4(10, 200, 0, 0), 7));
  list.push_back(heavy_command("IPv4 /20 delete to the /16", 0, FAMILY_IPV4, 20,
                               ipv4(10, 200, 64, 0), 0));
  list.push_back(heavy_command("IPv4 /16 delete over 256 level-3 nodes", 0, FAMILY_IPV4, 16,
                               ipv4(10, 200, 0, 0), 0));
endfunction

function automatic logic [15:0] queue_heavy(heavy_command_t command);
  if (command.add)
    return add_route(HEAVY_VRF, command.family, command.length, command.prefix,
                     hop_target(HEAVY_HOP + command.hop));
  return delete_route(HEAVY_VRF, command.family, command.length, command.prefix);
endfunction

// Read the node count of one level
task automatic node_use(int unsigned level, output int unsigned count);
  logic [31:0] value;
  logic [1:0] resp;
  registers.read(REG_NODE_USED + 12'(8 * level), value, resp);
  model.check(resp == RESP_OKAY, $sformatf("NODE_USED[%0d] read OKAY", level));
  count = value;
endtask

// Time one queued command alone, from its first beat to its completion
task automatic time_alone(string label, logic [15:0] tag, output longint cycles);
  longint first_beat;
  first_beat = -1;
  cycles = -1;
  while (cycles < 0) begin
    @(negedge clk);
    if (first_beat < 0 && command_if.fire) first_beat = cycle;
    if (first_beat >= 0 && completion_if.fire && completion_if.fire_data[15:0] == tag)
      cycles = cycle - first_beat;
    if (first_beat >= 0 && cycle - first_beat > 1000000) begin
      model.check(0, $sformatf("%s: no completion for tag %04h after 1000000 cycles", label, tag));
      return;
    end
  end
  $display("measured command time alone, %s: %0d cycles (make test)", label, cycles);
endtask

// Service time of each route command in a stream
// A command is served from the later of its last beat and the previous
// completion, so a command that waits in the queue is not charged for the
// commands ahead of it.
task automatic watch_service();
  bit frame_start;
  logic [15:0] frame_tag;
  logic [15:0] done_tag;
  longint service;
  frame_start = 1;
  while (service_on) begin
    @(negedge clk);
    if (command_if.fire) begin
      if (frame_start) frame_tag = command_if.fire_data[23:8];
      frame_start = command_if.fire_last;
      if (command_if.fire_last) command_arrival[frame_tag] = cycle;
    end
    if (completion_if.fire) begin
      done_tag = completion_if.fire_data[15:0];
      if (command_arrival.exists(done_tag)) begin
        service = cycle - ((command_arrival[done_tag] > service_last_done) ?
                           command_arrival[done_tag] : service_last_done);
        service_last_done = cycle;
        service_route_count++;
        if (heavy_label.exists(done_tag)) begin
          service_heavy_total += service;
          service_heavy_count++;
        end
        if (service > service_worst) begin
          service_worst = service;
          service_worst_label = heavy_label.exists(done_tag) ? heavy_label[done_tag] :
              $sformatf("trace command %04h", done_tag);
        end
        command_arrival.delete(done_tag);
      end
    end
  end
endtask

// Probe the routes of the heavy VRF on both lanes
task automatic probe_heavy();
  int unsigned count;
  count = 0;
  foreach (installed[i]) begin
    if (installed[i].vrf != HEAVY_VRF) continue;
    keys[count%2].queue.push_back(key_near(installed[i]));
    count++;
    if (keys[0].queue.size() > 256) wait_keys();
  end
  for (int upper = 0; upper < 256; upper += 17) begin
    keys[0].queue.push_back(random_key(HEAVY_VRF, FAMILY_IPV6, address_in(
                                       FAMILY_IPV6, heavy_ipv6(upper, 0), 40)));
    keys[1].queue.push_back(random_key(HEAVY_VRF, FAMILY_IPV4, address_in(
                                       FAMILY_IPV4, ipv4(10, 200, upper, 0), 24)));
  end
  wait_keys();
endtask

// Route churn with changes above hundreds of covered nodes
// The table of +table is loaded by command, and VRF 100 gets 384 IPv6 /48s
// in 256 level-5 nodes under 2001:db8::/32 and 256 IPv4 /28s in 256 level-3
// nodes under 10.200.0.0/16. Each heavy change is first timed alone. The
// churn trace of +churn_file then runs with both lanes at two keys per
// clock, and the heavy set is spread through it once. The average command
// time of that stream is checked against 960 cycles.
task automatic test_churn_worst();
  heavy_command_t heavy[$];
  int unsigned key_count;
  int unsigned load_count;
  int unsigned trace_count;
  int unsigned spacing;
  int unsigned next_heavy;
  int unsigned level3_before;
  int unsigned level3_after;
  int unsigned level5_before;
  int unsigned level5_after;
  logic [15:0] tag;
  longint alone;
  longint alone_worst;
  string alone_worst_label;
  longint start;
  longint finish;
  string table_path;
  string churn_path;
  int churn_file;
  if (!$value$plusargs("keys=%d", key_count)) key_count = 200000;
  if (!$value$plusargs("table=%s", table_path)) table_path = "";
  if (!$value$plusargs("churn_file=%s", churn_path)) churn_path = "";
  heavy_commands(heavy);

  // Load the table
  step("loading the table by command");
  start = cycle;
  if (table_path != "") load_by_command(table_path, load_count);
  else model.check(0, "churn_worst needs +table");
  for (int hop = 0; hop < 8; hop++)
    void'(write_hop(16'(HEAVY_HOP + hop), {32'hC0DE_0000 + hop, random.next()}));
  void'(barrier());
  wait_commands(20000000);
  $display("measured table load: %0d routes by command in %0d cycles (make test)", load_count,
           cycle - start);

  // Build the covered nodes under both heavy prefixes
  step("loading 384 IPv6 /48s and 256 IPv4 /28s into VRF 100");
  node_use(3, level3_before);
  node_use(5, level5_before);
  for (int upper = 0; upper < 256; upper++) begin
    void'(add_route(HEAVY_VRF, FAMILY_IPV6, 48, heavy_ipv6(upper, random.below(256)),
                    hop_target(HEAVY_HOP + 1 + upper % 7)));
    if (upper % 2 == 0)
      void'(add_route(HEAVY_VRF, FAMILY_IPV6, 48, heavy_ipv6(upper, 128 + random.below(128)),
                      hop_target(HEAVY_HOP + 1 + (upper + 3) % 7)));
    void'(add_route(HEAVY_VRF, FAMILY_IPV4, 28, ipv4(10, 200, upper, 16 * random.below(16)),
                    hop_target(HEAVY_HOP + 1 + (upper + 1) % 7)));
    throttle_commands(64, 32);
  end
  wait_commands(20000000);
  node_use(3, level3_after);
  node_use(5, level5_after);
  step($sformatf("level-3 nodes %0d to %0d, level-5 nodes %0d to %0d", level3_before, level3_after,
                 level5_before, level5_after));
  model.check(level3_after >= level3_before + 256 && level5_after >= level5_before + 256,
              "at least 256 new level-3 and 256 new level-5 nodes under the heavy prefixes");
  probe_heavy();

  // Time each heavy change alone
  step("each heavy change alone");
  alone_worst = 0;
  foreach (heavy[i]) begin
    time_alone(heavy[i].label, queue_heavy(heavy[i]), alone);
    wait_commands();
    if (alone > alone_worst) begin
      alone_worst = alone;
      alone_worst_label = heavy[i].label;
    end
    probe_heavy();
  end
  $display("measured worst command time alone: %0d cycles, %s (make test)", alone_worst,
           alone_worst_label);

  // Queue the keys and start the service monitor
  step("churn with the heavy changes and both lanes at two keys per clock");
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
  service_on = 1;
  service_worst = 0;
  service_worst_label = "none";
  service_heavy_total = 0;
  service_heavy_count = 0;
  service_route_count = 0;
  start = cycle;
  service_last_done = start;
  fork
    watch_service();
  join_none

  // Run the trace with one heavy change after every spacing trace commands
  spacing = 40;
  next_heavy = 0;
  trace_count = 0;
  churn_file = (churn_path != "") ? $fopen(churn_path, "r") : 0;
  if (churn_file == 0) model.check(0, {"cannot open churn trace ", churn_path});
  while (churn_file != 0 && churn_command(churn_file)) begin
    trace_count++;
    if (trace_count % spacing == 0 && next_heavy < heavy.size()) begin
      tag = queue_heavy(heavy[next_heavy]);
      heavy_label[tag] = heavy[next_heavy].label;
      next_heavy++;
    end
    throttle_commands(64, 32);
  end
  if (churn_file != 0) $fclose(churn_file);
  while (next_heavy < heavy.size()) begin
    tag = queue_heavy(heavy[next_heavy]);
    heavy_label[tag] = heavy[next_heavy].label;
    next_heavy++;
  end
  wait_commands(20000000);
  finish = cycle;
  @(negedge clk);
  @(negedge clk);
  service_on = 0;

  // Report and check the stream
  $display("measured route command time over %0d trace and %0d heavy commands: %0d cycles each, target 960 (make test)",
           trace_count, heavy.size(),
           (finish - start) / longint'(trace_count + heavy.size()));
  $display("measured worst single command in the stream: %0d cycles, %s (make test)",
           service_worst, service_worst_label);
  if (service_heavy_count != 0)
    $display("measured heavy commands in the stream: %0d cycles each over %0d (make test)",
             service_heavy_total / longint'(service_heavy_count), service_heavy_count);
  model.check(service_route_count == longint'(trace_count + heavy.size()), $sformatf(
              "%0d route completions timed, expected %0d", service_route_count,
              trace_count + heavy.size()));
  model.check(trace_count != 0, "churn trace read");
  model.check((finish - start) / longint'(trace_count + heavy.size()) <= 960,
              "average route command time within 960 cycles");
  wait_keys(2000000);
  count_bubbles = 0;
  $display("measured key port bubbles over %0d keys at two per clock: lane 0 %0d, lane 1 %0d, target 0 (make test)",
           key_count, key_bubbles[0], key_bubbles[1]);
  model.check(key_bubbles[0] == 0 && key_bubbles[1] == 0, "no bubble at two keys per clock");
  probe_heavy();
endtask

`GR_TEST("churn_worst", test_churn_worst())
