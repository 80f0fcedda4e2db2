// Head and tail block tests

typedef struct {
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
  int unsigned  hop;
} block_route_t;

typedef struct {
  logic         family;
  int unsigned  length;
  logic [127:0] prefix;
} block_node_t;

typedef struct {
  int unsigned node_used[16];
  int unsigned run_used[16];
  logic [31:0] reserve[16];
} block_pools_t;

localparam logic [11:0] BLOCKS_RESERVE_BASE = 12'h180;
localparam int unsigned BLOCKS_SPARSE_RUNS = 8;
localparam int unsigned BLOCKS_BOUNDARIES[22] = '{
    8, 9, 15, 16, 17, 18, 20, 24, 31, 32, 33, 36, 40, 48, 63, 64, 65, 127, 128, 129, 255, 256
};

logic [9:0] blocks_vrf;
block_route_t blocks_routes[$];
block_node_t blocks_nodes[$];
block_pools_t blocks_start;
int unsigned blocks_layout;
bit blocks_seen[257];
longint blocks_command_time;

// Base address of one entry of a node
function automatic logic [127:0] blocks_entry(block_node_t node, int unsigned entry);
  int unsigned top;
  top = node.family == FAMILY_IPV6 ? 128 : 32;
  return node.prefix | (128'(entry) << (top - node.length - 8));
endfunction

// Run word of one entry as a number, equal exactly where the run words are equal
// A child pointer is unique to its entry. A leaf is the longest covering
// route of at most the entry's length, or the empty leaf.
function automatic longint blocks_word(block_node_t node, int unsigned entry);
  logic [127:0] base;
  int unsigned entry_length;
  int unsigned best_length;
  int unsigned best_hop;
  entry_length = node.length + 8;
  base = blocks_entry(node, entry);
  best_length = 0;
  best_hop = 0;
  foreach (blocks_routes[i]) begin
    if (blocks_routes[i].family != node.family || blocks_routes[i].length == 0) continue;
    if (blocks_routes[i].length > entry_length) begin
      if (mask_prefix(blocks_routes[i].prefix, node.family, entry_length) == base)
        return -1 - longint'(entry);
    end else if (blocks_routes[i].length > best_length &&
                 mask_prefix(base, node.family, blocks_routes[i].length) ==
                 blocks_routes[i].prefix) begin
      best_length = blocks_routes[i].length;
      best_hop = blocks_routes[i].hop;
    end
  end
  return (longint'(best_length) << 32) | longint'(best_hop);
endfunction

function automatic int unsigned blocks_runs(block_node_t node);
  int unsigned runs;
  longint previous;
  longint word;
  runs = 1;
  previous = blocks_word(node, 0);
  for (int entry = 1; entry < 256; entry++) begin
    word = blocks_word(node, entry);
    if (word != previous) runs++;
    previous = word;
  end
  return runs;
endfunction

// A node is kept while a route longer than its own prefix lies below it
function automatic bit blocks_exists(block_node_t node);
  foreach (blocks_routes[i]) begin
    if (blocks_routes[i].family == node.family && blocks_routes[i].length > node.length &&
        mask_prefix(blocks_routes[i].prefix, node.family, node.length) == node.prefix)
      return 1;
  end
  return 0;
endfunction

function automatic int unsigned blocks_ceiling(int unsigned count);
  int unsigned size;
  size = 1;
  while (size < count) size = size * 2;
  return size;
endfunction

// Run words that a node of the given run count holds in its blocks
// Layout 1 is one block of the next power of two. Layout 2 is a head block of
// the largest power of two not above the count and a tail block of the
// smallest power of two that holds the rest, or no tail.
function automatic int unsigned blocks_words(int unsigned runs);
  int unsigned head;
  if (runs <= BLOCKS_SPARSE_RUNS) return 0;
  if (blocks_layout == 1) return blocks_ceiling(runs);
  head = 1;
  while (head * 2 <= runs) head = head * 2;
  return head + (runs == head ? 0 : blocks_ceiling(runs - head));
endfunction

// Block sizes for the progress line
function automatic string blocks_shape(int unsigned runs);
  int unsigned head;
  if (runs <= BLOCKS_SPARSE_RUNS) return "sparse";
  if (blocks_layout == 1) return $sformatf("block %0d", blocks_ceiling(runs));
  head = 1;
  while (head * 2 <= runs) head = head * 2;
  return $sformatf("head %0d tail %0d", head, runs == head ? 0 : blocks_ceiling(runs - head));
endfunction

function automatic void blocks_note(bit add, block_route_t route);
  route.prefix = mask_prefix(route.prefix, route.family, route.length);
  foreach (blocks_routes[i]) begin
    if (blocks_routes[i].family == route.family && blocks_routes[i].length == route.length &&
        blocks_routes[i].prefix == route.prefix) begin
      if (add) blocks_routes[i].hop = route.hop;
      else blocks_routes.delete(i);
      return;
    end
  end
  if (add) blocks_routes.push_back(route);
endfunction

// Queue one route command and keep the route list in step
function automatic logic [15:0] blocks_send(bit add, block_route_t route);
  blocks_note(add, route);
  if (add)
    return add_route(blocks_vrf, route.family, route.length, route.prefix, hop_target(route.hop));
  return delete_route(blocks_vrf, route.family, route.length, route.prefix);
endfunction

task automatic blocks_read_pools(output block_pools_t pools);
  logic [31:0] value;
  logic [1:0] resp;
  bit okay;
  okay = 1;
  for (int level = 0; level < 16; level++) begin
    registers.read(REG_NODE_USED + 12'(8 * level), value, resp);
    pools.node_used[level] = value;
    okay &= resp == RESP_OKAY;
    registers.read(REG_NODE_USED + 12'(8 * level + 4), value, resp);
    pools.run_used[level] = value;
    okay &= resp == RESP_OKAY;
    registers.read(BLOCKS_RESERVE_BASE + 12'(4 * level), value, resp);
    pools.reserve[level] = value;
    okay &= resp == RESP_OKAY;
  end
  model.check(okay, "NODE_USED, RUN_USED and RESERVE reads answer OKAY");
endtask

// Wait until limbo has returned every block
// Keys must be idle, because every lookup admitted before a retirement
// holds its blocks.
task automatic blocks_wait_limbo();
  logic [31:0] value;
  logic [1:0] resp;
  longint start;
  start = cycle;
  do begin
    repeat (20) @(negedge clk);
    registers.read(REG_EPOCH, value, resp);
    if (cycle - start > 100000) begin
      model.check(0, $sformatf("limbo still holds %0d entries after 100000 cycles", value[31:16]));
      return;
    end
  end while (value[31:16] != 0);
  repeat (40) @(negedge clk);
endtask

// Compare the occupancy registers with the listed nodes
task automatic blocks_check_pools(string what);
  block_pools_t now;
  int unsigned runs[16];
  int unsigned nodes[16];
  blocks_wait_limbo();
  blocks_read_pools(now);
  runs  = blocks_start.run_used;
  nodes = blocks_start.node_used;
  foreach (blocks_nodes[i]) begin
    int unsigned level;
    level = blocks_nodes[i].length / 8;
    runs[level] += blocks_words(blocks_runs(blocks_nodes[i]));
    if (level != 0 && blocks_exists(blocks_nodes[i])) nodes[level]++;
  end
  for (int level = 0; level < 16; level++) begin
    model.check(now.run_used[level] == runs[level], $sformatf(
                "%s: RUN_USED[%0d] expected %0d, seen %0d", what, level, runs[level],
                now.run_used[level]));
    model.check(now.reserve[level] == blocks_start.reserve[level], $sformatf(
                "%s: RESERVE[%0d] expected %08h as at the start, seen %08h", what, level,
                blocks_start.reserve[level], now.reserve[level]));
    if (level != 0)
      model.check(now.node_used[level] == nodes[level], $sformatf(
                  "%s: NODE_USED[%0d] expected %0d, seen %0d", what, level, nodes[level],
                  now.node_used[level]));
    else
      model.check(blocks_routes.size() != 0 || now.node_used[0] == blocks_start.node_used[0],
                  $sformatf("%s: NODE_USED[0] expected %0d with no route, seen %0d", what,
                            blocks_start.node_used[0], now.node_used[0]));
  end
endtask

// Look up every entry of a node from both lanes
task automatic blocks_probe(block_node_t node);
  for (int entry = 0; entry < 256; entry++) begin
    logic [127:0] base;
    base = blocks_entry(node, entry);
    for (int lane = 0; lane < 2; lane++)
      keys[lane].queue.push_back(random_key(blocks_vrf, node.family, address_in(
                                            node.family, base, node.length + 8)));
  end
  wait_keys();
endtask

// Wait for the completion of one tag and time it from the first beat
task automatic blocks_wait_tag(logic [15:0] tag);
  longint first_beat;
  longint done;
  first_beat = -1;
  done = -1;
  while (done < 0) begin
    @(negedge clk);
    if (first_beat < 0 && command_if.fire) first_beat = cycle;
    if (completion_if.fire && completion_if.fire_data[15:0] == tag) done = cycle;
    if (first_beat >= 0 && cycle - first_beat > 200000) begin
      model.check(0, $sformatf("no completion for tag %04h after 200000 cycles", tag));
      return;
    end
  end
  blocks_command_time = first_beat >= 0 ? done - first_beat : 0;
  wait_commands();
endtask

// One route command with lookups running, then every entry probed and the pools checked
// A probe index past the list probes every listed node.
task automatic blocks_apply(bit add, block_route_t route, int unsigned probe_index);
  logic [15:0] tag;
  block_node_t node;
  int unsigned runs;
  int unsigned failed_before;
  failed_before = model.failed;
  node = blocks_nodes[probe_index < blocks_nodes.size() ? probe_index : blocks_nodes.size() - 1];

  // Send the command under focused lookups
  feeder_focus = '{'{blocks_vrf, node.family, node.length, node.prefix}};
  start_feeder();
  repeat (1 + random.below(16)) @(negedge clk);
  tag = blocks_send(add, route);
  blocks_wait_tag(tag);
  repeat (random.below(24)) @(negedge clk);
  stop_feeder();
  wait_keys();

  // Probe and check
  if (probe_index < blocks_nodes.size()) blocks_probe(node);
  else foreach (blocks_nodes[i]) if (blocks_nodes[i].length != 0) blocks_probe(blocks_nodes[i]);
  runs = blocks_runs(node);
  blocks_seen[runs] = 1;
  blocks_check_pools($sformatf("%s /%0d %032h", add ? "add" : "delete", route.length,
                               route.prefix));
  if (probe_index < blocks_nodes.size())
    step($sformatf("%s /%0d entry %0d hop %0d: %0d runs (%s), %0d cycles, %0d new failures",
                   add ? "add" : "delete", route.length,
                   (route.prefix >> ((route.family ? 128 : 32) - node.length - 8)) & 255,
                   route.hop, runs, blocks_shape(runs), blocks_command_time,
                   model.failed - failed_before));
  else
    step($sformatf("%s /%0d hop %0d: %0d nodes probed, %0d cycles, %0d new failures",
                   add ? "add" : "delete", route.length, route.hop, blocks_nodes.size() - 1,
                   blocks_command_time, model.failed - failed_before));
endtask

// Require every listed run count to have been reached
function automatic void blocks_check_boundaries(string what);
  string missed;
  missed = "";
  foreach (BLOCKS_BOUNDARIES[i])
    if (!blocks_seen[BLOCKS_BOUNDARIES[i]]) missed = {missed, $sformatf(" %0d", BLOCKS_BOUNDARIES[i])};
  model.check(missed == "", $sformatf("%s: run counts never reached:%s", what, missed));
  step(missed == "" ? $sformatf("%s: every boundary run count reached", what) :
                      $sformatf("%s: boundary run counts missed:%s", what, missed));
endfunction

function automatic void blocks_clear_seen();
  foreach (blocks_seen[i]) blocks_seen[i] = 0;
endfunction

// Next hops, start occupancy and layout
task automatic blocks_setup(logic [9:0] vrf);
  if (!$value$plusargs("run_blocks=%d", blocks_layout)) blocks_layout = 2;
  step($sformatf("expected run layout: %s", blocks_layout == 1 ? "one block per node" :
                 "head and tail blocks"));
  blocks_vrf = vrf;
  blocks_routes.delete();
  for (int hop = 1; hop < 320; hop++) begin
    void'(write_hop(16'(hop), {32'hB10C_0000 + hop, random.next()}));
    throttle_commands(64, 32);
  end
  void'(barrier());
  wait_commands();
  results[0].set_backpressure(90, 2, 50);
  results[1].set_backpressure(90, 2, 50);
  blocks_wait_limbo();
  blocks_read_pools(blocks_start);
  step($sformatf("start: RUN_USED[2] %0d, RUN_USED[5] %0d, RESERVE[2] %08h",
                 blocks_start.run_used[2], blocks_start.run_used[5], blocks_start.reserve[2]));
endtask

// Remove every route, then require the pools at their start values
task automatic blocks_check_empty();
  block_route_t remaining[$];
  remaining = blocks_routes;
  feeder_focus.delete();
  start_feeder();
  foreach (remaining[i]) begin
    void'(blocks_send(0, remaining[i]));
    throttle_commands(32, 16);
  end
  wait_commands();
  stop_feeder();
  wait_keys();
  blocks_check_pools("every route deleted");
  step("pools back at their start values");
endtask

// IPv4 node 10.1.0.0/16 grown from 1 to 256 runs and back
// The /16 and one route each of /17 to /24 give runs of widths 128 down to 1
// at entries 128, 64, ... 1, and the /16 keeps entry 0, so 9 runs. Each
// further /24 is added at the first entry of its run, which splits the run
// or replaces a run of one entry. The count rises by one or stays, so it
// passes every value from 9 to 256, and the deletes in reverse order pass
// them again.
task automatic test_blocks_v4();
  block_route_t grown[$];
  blocks_setup(21);
  blocks_nodes = '{
      '{FAMILY_IPV4, 0, '0},
      '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0)},
      '{FAMILY_IPV4, 16, ipv4(10, 1, 0, 0)}
  };

  // List the routes in the order of growth
  grown.push_back('{FAMILY_IPV4, 16, ipv4(10, 1, 0, 0), 1});
  for (int length = 17; length <= 24; length++)
    grown.push_back('{FAMILY_IPV4, length, ipv4(10, 1, 256 >> (length - 16), 0), length - 15});
  for (int entry = 0; entry < 256; entry++)
    if (entry != 1) grown.push_back('{FAMILY_IPV4, 24, ipv4(10, 1, entry, 0), 10 + entry});

  step($sformatf("grow 10.1.0.0/16 with %0d routes", grown.size()));
  blocks_clear_seen();
  foreach (grown[i]) blocks_apply(1, grown[i], 2);
  blocks_check_boundaries("growing");

  step("shrink in reverse order");
  blocks_clear_seen();
  for (int i = grown.size() - 1; i >= 0; i--) blocks_apply(0, grown[i], 2);
  blocks_check_boundaries("shrinking");
  blocks_check_empty();
endtask

// IPv6 node 2001:db8:aa00::/40 grown to 256 runs, then emptied in random order
// The /41 to /48 routes are placed from the low end (entries 0, 128, 192 ...
// 254) and the /40 keeps entry 255. The /48s are then added from entry 253
// down, each at the last entry of its run, so the count again rises by one
// or stays. The inherited /40 leaf stays the last run until entry 255 is
// added, so at most counts it lies in the tail, and at the counts in
// rewrite_at the /40 is changed and restored to rewrite it there.
task automatic test_blocks_v6();
  int unsigned rewrite_at[15] = '{9, 10, 12, 17, 18, 20, 33, 34, 36, 65, 66, 68, 129, 130, 132};
  bit rewritten[257];
  block_route_t grown[$];
  block_route_t order[$];
  block_route_t covering;
  logic [127:0] base;
  int unsigned runs;
  base = {16'h2001, 16'h0db8, 8'haa, 88'd0};
  blocks_setup(22);
  blocks_nodes.delete();
  for (int length = 0; length <= 40; length += 8)
    blocks_nodes.push_back('{FAMILY_IPV6, length, mask_prefix(base, FAMILY_IPV6, length)});
  foreach (rewritten[i]) rewritten[i] = 0;

  // List the routes in the order of growth
  covering = '{FAMILY_IPV6, 40, base, 1};
  grown.push_back(covering);
  for (int length = 41; length <= 48; length++)
    grown.push_back('{FAMILY_IPV6, length, base | (128'(256 - (256 >> (length - 41))) << 80),
                      length - 39});
  for (int entry = 253; entry >= 0; entry--)
    grown.push_back('{FAMILY_IPV6, 48, base | (128'(entry) << 80), 10 + entry});
  grown.push_back('{FAMILY_IPV6, 48, base | (128'(255) << 80), 265});

  step($sformatf("grow 2001:db8:aa00::/40 with %0d routes", grown.size()));
  blocks_clear_seen();
  foreach (grown[i]) begin
    blocks_apply(1, grown[i], 5);
    runs = blocks_runs(blocks_nodes[5]);
    foreach (rewrite_at[j]) begin
      if (runs == rewrite_at[j] && !rewritten[runs]) begin
        rewritten[runs] = 1;
        step($sformatf("rewrite the inherited /40 leaf at %0d runs", runs));
        covering.hop = 300 + j;
        blocks_apply(1, covering, 5);
        covering.hop = 1;
        blocks_apply(1, covering, 5);
      end
    end
  end
  blocks_check_boundaries("growing");
  foreach (rewrite_at[j])
    model.check(rewritten[rewrite_at[j]], $sformatf("/40 rewritten at %0d runs", rewrite_at[j]));

  // Shuffle the deletes
  order = grown;
  for (int i = order.size() - 1; i > 0; i--) begin
    int unsigned other;
    block_route_t swap;
    other = random.below(i + 1);
    swap = order[i];
    order[i] = order[other];
    order[other] = swap;
  end
  step("delete in random order");
  foreach (order[i]) blocks_apply(0, order[i], 5);
  blocks_check_empty();
endtask

// Level-2 node of a given run count under 10.<second>.0.0/16 with no /16
// Entries 0 to runs - 4 and runs - 2 hold /24s, and entry runs - 3 and the
// entries from runs - 1 up hold the empty leaf, which a shorter prefix
// above replaces in place. The last run is therefore inherited and lies in
// the tail whenever the count is not a power of two.
function automatic void blocks_load_node(int unsigned second, int unsigned runs);
  for (int entry = 0; entry + 1 < runs; entry++) begin
    if (entry != runs - 3)
      void'(blocks_send(1, '{FAMILY_IPV4, 24, ipv4(10, second, entry, 0), 10 + entry}));
  end
endfunction

task automatic blocks_load_cover(int unsigned counts[12]);
  feeder_focus.delete();
  start_feeder();
  foreach (counts[i]) begin
    blocks_load_node(1 + i, counts[i]);
    throttle_commands(32, 16);
  end
  wait_commands();
  stop_feeder();
  wait_keys();
  foreach (blocks_nodes[i]) begin
    if (blocks_nodes[i].length == 16)
      model.check(blocks_runs(blocks_nodes[i]) == counts[i - 2], $sformatf(
                  "node 10.%0d.0.0/16 built with %0d runs, expected %0d", i - 1,
                  blocks_runs(blocks_nodes[i]), counts[i - 2]));
  end
  foreach (blocks_nodes[i]) if (blocks_nodes[i].length != 0) blocks_probe(blocks_nodes[i]);
  blocks_check_pools("nodes loaded");
  step($sformatf("%0d routes loaded under 10.1 to 10.12", blocks_routes.size()));
endtask

// Short prefixes over nodes whose inherited leaves lie in small tails, and a reset in one
task automatic test_blocks_cover();
  int unsigned counts[12] = '{9, 10, 12, 17, 18, 20, 33, 34, 36, 65, 66, 68};
  block_route_t short_routes[7];
  bit short_add[7] = '{1, 1, 1, 1, 0, 0, 0};
  longint add_time;
  int unsigned wait_time;
  longint start;
  logic [15:0] tag;
  bit completed;
  block_pools_t after_reset;
  blocks_setup(23);
  blocks_nodes = '{'{FAMILY_IPV4, 0, '0}, '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0)}};
  for (int second = 1; second <= 12; second++)
    blocks_nodes.push_back('{FAMILY_IPV4, 16, ipv4(10, second, 0, 0)});
  short_routes = '{
      '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), 300},
      '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), 301},
      '{FAMILY_IPV4, 12, ipv4(10, 0, 0, 0), 302},
      '{FAMILY_IPV4, 16, ipv4(10, 3, 0, 0), 303},
      '{FAMILY_IPV4, 16, ipv4(10, 3, 0, 0), 303},
      '{FAMILY_IPV4, 12, ipv4(10, 0, 0, 0), 302},
      '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), 301}
  };
  blocks_load_cover(counts);

  step("short prefixes added, changed and deleted over the nodes");
  add_time = 0;
  foreach (short_routes[i]) begin
    blocks_apply(short_add[i], short_routes[i], blocks_nodes.size());
    if (i == 0) add_time = blocks_command_time;
  end

  // Reset inside the second half of a /8 add, where the leaves are rewritten in place
  step($sformatf("the /8 add took %0d cycles, add it again and reset inside it", add_time));
  feeder_focus = '{'{blocks_vrf, FAMILY_IPV4, 8, ipv4(10, 0, 0, 0)}};
  start_feeder();
  tag = blocks_send(1, '{FAMILY_IPV4, 8, ipv4(10, 0, 0, 0), 304});
  start = cycle;
  while (!command_if.fire && cycle - start < 100000) @(negedge clk);
  wait_time = int'(add_time / 2) + random.below(int'(add_time * 2 / 5) + 1);
  completed = 0;
  repeat (wait_time) begin
    @(negedge clk);
    if (completion_if.fire && completion_if.fire_data[15:0] == tag) completed = 1;
  end
  model.check(!completed, "the /8 add was still running when reset was applied");
  step($sformatf("reset %0d cycles after the first beat of the /8 add", wait_time));
  stop_feeder();
  apply_reset(4 + random.below(4));
  installed.delete();
  feeder_focus.delete();
  blocks_routes.delete();
  wait_ready();

  // Require empty tables and free pools after reset
  blocks_read_pools(after_reset);
  for (int level = 0; level < 16; level++) begin
    model.check(after_reset.node_used[level] == blocks_start.node_used[level] &&
                after_reset.run_used[level] == blocks_start.run_used[level] &&
                after_reset.reserve[level] == blocks_start.reserve[level], $sformatf(
                "after reset: level %0d NODE_USED %0d RUN_USED %0d RESERVE %08h, expected %0d %0d %08h",
                level, after_reset.node_used[level], after_reset.run_used[level],
                after_reset.reserve[level], blocks_start.node_used[level],
                blocks_start.run_used[level], blocks_start.reserve[level]));
  end
  foreach (blocks_nodes[i]) if (blocks_nodes[i].length == 16) blocks_probe(blocks_nodes[i]);
  step("tables empty after reset");

  // Reload and run the short prefixes again
  for (int hop = 1; hop < 320; hop++) begin
    void'(write_hop(16'(hop), {32'hB0A0_0000 + hop, random.next()}));
    throttle_commands(64, 32);
  end
  void'(barrier());
  wait_commands();
  blocks_load_cover(counts);
  foreach (short_routes[i]) blocks_apply(short_add[i], short_routes[i], blocks_nodes.size());
  blocks_check_empty();
endtask

// Head and tail block tests
`GR_TEST("blocks_v4", test_blocks_v4())
`GR_TEST("blocks_v6", test_blocks_v6())
`GR_TEST("blocks_cover", test_blocks_cover())
