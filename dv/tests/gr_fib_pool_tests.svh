// Pool exhaustion tests of the small-pool parameter set

// Delete reserve of every level: one node and one run block of every order
localparam int unsigned POOL_LEVELS = gr_pkg::LEVELS;
localparam int unsigned POOL_NODE_RESERVE = 1;
localparam int unsigned POOL_RUN_RESERVE = 2 * (1 << gr_pkg::MAX_ORDER) - 1;
localparam int unsigned POOL_LEVEL1_NODES = gr_pkg::NODE_DEPTH[1];
localparam int unsigned POOL_LEVEL2_NODES = gr_pkg::NODE_DEPTH[2];
localparam logic [11:0] REG_RESERVE = 12'h180;

typedef struct {
  int unsigned node_used[POOL_LEVELS];
  int unsigned run_used[POOL_LEVELS];
} occupancy_t;

// Completions and refused allocations seen while the tests run
logic [7:0] pool_code[logic [15:0]];
logic [3:0] pool_level[logic [15:0]];
int unsigned refused_add_waits;
int unsigned refused_delete_waits;
int unsigned refused_delete_runs[POOL_LEVELS];
int unsigned granted_add_nodes[POOL_LEVELS];
bit pool_watch_on;

// Record completions on the rising edge
// Sample here as the port monitor does. The test reads the codes on the
// falling edge that ends wait_commands, and a watcher woken by that edge
// could run after the test.
always @(posedge clk) begin
  if (pool_watch_on && completion_if.tvalid && completion_if.tready) begin
    pool_code[completion_if.tdata[15:0]]  = completion_if.tdata[31:24];
    pool_level[completion_if.tdata[15:0]] = completion_if.tdata[36:33];
  end
end

// Count node grants of adds and refusals that send the rebuilder to wait for limbo
task automatic pool_watch();
  while (pool_watch_on) begin
    @(negedge clk);
    if (dut.alloc_if.node_ack && dut.alloc_if.node_ok && dut.alloc_if.add_cmd)
      granted_add_nodes[dut.alloc_if.node_level]++;
    if (((dut.alloc_if.node_ack && !dut.alloc_if.node_ok) ||
         (dut.alloc_if.run_ack && !dut.alloc_if.run_ok)) && !dut.alloc_if.limbo_empty &&
        !dut.alloc_if.retire_full) begin
      if (dut.alloc_if.add_cmd) refused_add_waits++;
      else refused_delete_waits++;
      if (dut.alloc_if.run_ack && !dut.alloc_if.add_cmd)
        refused_delete_runs[dut.alloc_if.run_level]++;
    end
  end
endtask

function automatic void clear_counters();
  refused_add_waits = 0;
  refused_delete_waits = 0;
  foreach (refused_delete_runs[level]) refused_delete_runs[level] = 0;
  foreach (granted_add_nodes[level]) granted_add_nodes[level] = 0;
endfunction

// Check the completion of one command
function automatic void expect_code(logic [15:0] tag, logic [7:0] code, int unsigned level,
                                    string what);
  bit seen;
  seen = pool_code.exists(tag);
  model.check(
      seen && pool_code[tag] == code && (code != CODE_POOL_FULL || pool_level[tag] == 4'(level)),
      $sformatf(
      "%s: expected code %0d level %0d, seen %s",
      what,
      code,
      code == CODE_POOL_FULL ? level : 0,
      seen ? $sformatf(
          "code %0d level %0d", pool_code[tag], pool_level[tag]
      ) : "no completion"
      ));
endfunction

function automatic bit pool_full(logic [15:0] tag);
  return pool_code.exists(tag) && pool_code[tag] == CODE_POOL_FULL;
endfunction

// Wait until limbo has returned every block
task automatic wait_limbo();
  logic [31:0] value;
  logic [1:0] resp;
  longint start;
  start = cycle;
  do begin
    repeat (20) @(negedge clk);
    registers.read(REG_EPOCH, value, resp);
    if (cycle - start > 100000) begin
      model.check(0, "limbo not empty after 100000 cycles");
      return;
    end
  end while (value[31:16] != 0);
  repeat (40) @(negedge clk);
endtask

task automatic read_occupancy(output occupancy_t occupancy);
  logic [31:0] value;
  logic [ 1:0] resp;
  for (int level = 0; level < POOL_LEVELS; level++) begin
    registers.read(REG_NODE_USED + 12'(8 * level), value, resp);
    occupancy.node_used[level] = value;
    registers.read(REG_NODE_USED + 12'(8 * level + 4), value, resp);
    occupancy.run_used[level] = value;
  end
endtask

function automatic void compare_occupancy(occupancy_t earlier, occupancy_t later, string what);
  for (int level = 0; level < POOL_LEVELS; level++) begin
    model.check(earlier.node_used[level] == later.node_used[level], $sformatf(
                "%s: NODE_USED[%0d] expected %0d, seen %0d",
                what,
                level,
                earlier.node_used[level],
                later.node_used[level]
                ));
    model.check(earlier.run_used[level] == later.run_used[level], $sformatf(
                "%s: RUN_USED[%0d] expected %0d, seen %0d",
                what,
                level,
                earlier.run_used[level],
                later.run_used[level]
                ));
  end
endfunction

// Reference model of one level's run reserve
// A delete takes the smallest held block of its order or above. The upper
// buddies of a split block are held again at the orders below it.
bit reserve_model[gr_pkg::MAX_ORDER+1];

function automatic void reserve_model_fill();
  foreach (reserve_model[order]) reserve_model[order] = 1;
endfunction

function automatic bit reserve_model_take(int unsigned order);
  for (int unsigned source = order; source <= gr_pkg::MAX_ORDER; source++) begin
    if (reserve_model[source]) begin
      reserve_model[source] = 0;
      for (int unsigned split = order; split < source; split++) reserve_model[split] = 1;
      return 1;
    end
  end
  return 0;
endfunction

function automatic int unsigned reserve_model_words();
  int unsigned words = 0;
  foreach (reserve_model[order]) if (reserve_model[order]) words += 1 << order;
  return words;
endfunction

// Head and tail block orders of a dense run array, tail -1 when there is none
function automatic void run_array_orders(int unsigned count, output int head, output int tail);
  head = $clog2(count + 1) - 1;
  tail = (count == (1 << head)) ? -1 : $clog2(count - (1 << head));
endfunction

// Take the head and then the tail of a run array from the reserve model
function automatic bit reserve_model_take_array(int unsigned count);
  int head;
  int tail;
  run_array_orders(count, head, tail);
  if (!reserve_model_take(head)) return 0;
  return (tail < 0) || reserve_model_take(tail);
endfunction

// Compare the reserve register of a level
task automatic check_reserve_register(int unsigned level, int unsigned nodes, int unsigned words);
  logic [31:0] value;
  logic [ 1:0] resp;
  registers.read(REG_RESERVE + 12'(4 * level), value, resp);
  step($sformatf("RESERVE[%0d] reads %0d nodes and %0d run words", level, value[15:0], value[31:16]
       ));
  model.check(resp == RESP_OKAY && value == {16'(words), 16'(nodes)}, $sformatf(
              "RESERVE[%0d]: expected %0d nodes and %0d words OKAY, seen %08h resp %0d",
              level,
              nodes,
              words,
              value,
              resp
              ));
endtask

// Probe every installed route from both lanes
// Pause the feeder meanwhile, because wait_keys never ends while it refills
// the key queues.
task automatic probe_routes();
  bit feeding;
  feeding = feeder_on;
  if (feeding) stop_feeder();
  step($sformatf("probe %0d routes from both lanes", installed.size()));
  foreach (installed[i]) begin
    keys[0].queue.push_back(key_near(installed[i]));
    keys[1].queue.push_back(key_near(installed[i]));
    if (keys[0].queue.size() > 128) wait_keys();
  end
  wait_keys();
  if (feeding) start_feeder();
endtask

task automatic pool_setup();
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {32'hB0B0_0000 + hop, 32'(hop)}));
  void'(barrier());
  wait_commands();
  pool_watch_on = 1;
  clear_counters();
  fork
    pool_watch();
  join_none
  model.allow_capacity_errors = 1;
endtask

// Add one IPv4 route in VRF 1 and wait for its completion
task automatic add_and_wait(int unsigned a, int unsigned b, int unsigned c, int unsigned length,
                            int unsigned hop, output logic [15:0] tag);
  tag = add_route(1, FAMILY_IPV4, length, ipv4(a, b, c, 0), hop_target(hop));
  wait_commands();
endtask

task automatic delete_and_wait(int unsigned a, int unsigned b, int unsigned c, int unsigned length,
                               output logic [15:0] tag);
  tag = delete_route(1, FAMILY_IPV4, length, ipv4(a, b, c, 0));
  wait_commands();
endtask

// Routes x.1, x.3, ... of a /8, one next hop each, for a node of 2 m + 1 runs
task automatic add_odd_routes(int unsigned first, int unsigned count, string what);
  logic [15:0] tag;
  for (int route = 0; route < count; route++) begin
    add_and_wait(first, 2 * route + 1, 0, 16, (first + route) % 64, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("%s: add %0d.%0d/16", what, first, 2 * route + 1));
  end
endtask

// Routes x.1 to x.count of a /8, each with its own next hop, for a node of count + 2 runs
task automatic add_adjacent_routes(int unsigned first, int unsigned count, string what);
  logic [15:0] tag;
  for (int route = 1; route <= count; route++) begin
    add_and_wait(first, route, 0, 16, (first + route) % 64, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("%s: add %0d.%0d/16", what, first, route));
  end
endtask

// A sparse level-1 node of eight runs whose middle /16 shares a run with its neighbours
task automatic add_split_node(int unsigned first);
  logic [15:0] tag;
  int unsigned second[6] = '{1, 2, 3, 10, 20, 255};
  int unsigned hop[6] = '{5, 5, 5, 6, 7, 8};
  foreach (second[i]) begin
    add_and_wait(first, second[i], 0, 16, hop[i], tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("split node: add %0d.%0d/16", first, second[i]));
  end
endtask

// Fill the level-1 run pool with nodes of nine runs until an add is refused
task automatic fill_level1_runs(int unsigned first, output int unsigned next, output int nodes);
  logic [15:0] tag;
  bit full;
  full  = 0;
  nodes = 0;
  next  = first;
  while (!full && next < first + 60) begin
    for (int route = 0; route < 4 && !full; route++) begin
      add_and_wait(next, 2 * route + 1, 0, 16, (next + route) % 64, tag);
      if (pool_full(tag)) begin
        full = 1;
        expect_code(tag, CODE_POOL_FULL, 1, $sformatf("fill: add %0d.%0d/16", next, 2 * route + 1));
        model.check(route == 3, $sformatf(
                    "fill: pool-full on route %0d of %0d.0.0.0/8, expected the dense conversion",
                    route,
                    next
                    ));
      end else begin
        expect_code(tag, CODE_NONE, 0, $sformatf("fill: add %0d.%0d/16", next, 2 * route + 1));
      end
    end
    if (!full) nodes++;
    next++;
  end
  model.check(full, "fill: no add was refused");
  step($sformatf("level-1 run pool full after %0d dense nodes", nodes));
endtask

// Pool-full in the middle of a rebuild leaves every lookup as it was
task automatic test_pool_exhaust();
  logic [15:0] tag;
  occupancy_t earlier;
  occupancy_t later;
  int unsigned filled;
  bit full;
  logic [31:0] value;
  logic [1:0] resp;
  pool_setup();
  start_feeder();

  step("two routes under 5.0.0.0/8 and 6.0.0.0/8");
  for (int first = 5; first <= 6; first++)
    for (int second = 1; second <= 2; second++) begin
      add_and_wait(first, second, 0, 16, first * 2 + second, tag);
      expect_code(tag, CODE_NONE, 0, "setup add");
    end

  step("fill the level-1 node pool with one /16 under each /8");
  full   = 0;
  filled = 0;
  for (int first = 7; first < 7 + POOL_LEVEL1_NODES && !full; first++) begin
    add_and_wait(first, 1, 0, 16, first % 64, tag);
    if (pool_full(tag)) full = 1;
    else begin
      expect_code(tag, CODE_NONE, 0, $sformatf("fill: add %0d.1.0.0/16", first));
      filled++;
    end
  end
  expect_code(tag, CODE_POOL_FULL, 1, "fill: last add");
  wait_limbo();
  registers.read(REG_NODE_USED + 12'(8), value, resp);
  step($sformatf("level-1 node pool full after %0d /8s, NODE_USED[1] reads %0d", filled, value));
  model.check(value == POOL_LEVEL1_NODES - POOL_NODE_RESERVE, $sformatf(
              "NODE_USED[1] at pool-full: expected %0d, seen %0d",
              POOL_LEVEL1_NODES - POOL_NODE_RESERVE,
              value
              ));
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("adds that fail at level 1 after allocating below it");
  read_occupancy(earlier);
  feeder_focus = '{
      '{1, FAMILY_IPV4, 16, ipv4(7, 1, 0, 0)},
      '{1, FAMILY_IPV4, 24, ipv4(7, 1, 5, 0)}
  };
  feeder_focus_percent = 90;
  clear_counters();
  add_and_wait(7, 1, 5, 24, 40, tag);
  expect_code(tag, CODE_POOL_FULL, 1, "add 7.1.5.0/24");
  step($sformatf(
       "add 7.1.5.0/24 was granted %0d level-2 nodes before level 1 refused", granted_add_nodes[2]
       ));
  model.check(granted_add_nodes[2] != 0,
              "add 7.1.5.0/24 was refused before it took a level-2 node");

  clear_counters();
  tag = add_route(1, FAMILY_IPV4, 32, ipv4(7, 1, 6, 7), hop_target(41));
  wait_commands();
  expect_code(tag, CODE_POOL_FULL, 1, "add 7.1.6.7/32");
  step($sformatf(
       "add 7.1.6.7/32 was granted %0d level-3 and %0d level-2 nodes before level 1 refused",
       granted_add_nodes[3],
       granted_add_nodes[2]
       ));
  model.check(granted_add_nodes[3] != 0 && granted_add_nodes[2] != 0,
              "add 7.1.6.7/32 was refused before it took a node at levels 3 and 2");
  repeat (500) @(negedge clk);
  probe_routes();
  wait_limbo();
  read_occupancy(later);
  compare_occupancy(earlier, later, "after the refused adds");
  feeder_focus.delete();
  feeder_focus_percent = 70;

  step("deletes that copy a level-1 node take the reserve");
  delete_and_wait(5, 2, 0, 16, tag);
  expect_code(tag, CODE_NONE, 0, "delete 5.2.0.0/16");
  delete_and_wait(6, 2, 0, 16, tag);
  expect_code(tag, CODE_NONE, 0, "delete 6.2.0.0/16");
  add_and_wait(5, 3, 0, 16, 20, tag);
  expect_code(tag, CODE_POOL_FULL, 1, "add 5.3.0.0/16 with only the reserve free");
  wait_limbo();
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("a delete that frees a level-1 node lets the add through");
  delete_and_wait(7, 1, 0, 16, tag);
  expect_code(tag, CODE_NONE, 0, "delete 7.1.0.0/16");
  add_and_wait(5, 3, 0, 16, 20, tag);
  expect_code(tag, CODE_NONE, 0, "add 5.3.0.0/16");
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Wait for limbo and retry while a stalled lane holds its results
task automatic test_pool_limbo();
  logic [15:0] tag;
  logic [15:0] delete_tag;
  logic [15:0] add_tag;
  int unsigned filled;
  bit full;
  logic [31:0] value;
  logic [1:0] resp;
  pool_setup();
  start_feeder();

  step("fill the level-2 node pool with one /24 under each /16");
  full   = 0;
  filled = 0;
  for (int second = 1; second < 1 + POOL_LEVEL2_NODES && !full; second++) begin
    add_and_wait(1, second, 1, 24, second % 64, tag);
    if (pool_full(tag)) full = 1;
    else begin
      expect_code(tag, CODE_NONE, 0, $sformatf("fill: add 1.%0d.1.0/24", second));
      filled++;
    end
  end
  expect_code(tag, CODE_POOL_FULL, 2, "fill: last add");
  wait_limbo();
  registers.read(REG_NODE_USED + 12'(16), value, resp);
  step($sformatf("level-2 node pool full after %0d /24s, NODE_USED[2] reads %0d", filled, value));
  model.check(value == POOL_LEVEL2_NODES - POOL_NODE_RESERVE, $sformatf(
              "NODE_USED[2] at pool-full: expected %0d, seen %0d",
              POOL_LEVEL2_NODES - POOL_NODE_RESERVE,
              value
              ));

  step("stall lane 0, then a delete and an add that needs its node");
  results[0].paused = 1;
  feeder_focus = '{
      '{1, FAMILY_IPV4, 24, ipv4(1, 1, 1, 0)},
      '{1, FAMILY_IPV4, 24, ipv4(1, 50, 1, 0)}
  };
  repeat (1000) @(negedge clk);
  clear_counters();
  delete_tag = delete_route(1, FAMILY_IPV4, 24, ipv4(1, 1, 1, 0));
  add_tag = add_route(1, FAMILY_IPV4, 24, ipv4(1, 50, 1, 0), hop_target(50));
  wait_commands();
  expect_code(delete_tag, CODE_NONE, 0, "delete 1.1.1.0/24");
  expect_code(add_tag, CODE_NONE, 0, "add 1.50.1.0/24 after the wait for limbo");
  step($sformatf("%0d refused add requests waited for limbo", refused_add_waits));
  model.check(refused_add_waits != 0,
              "the add's node request was never refused with limbo pending, so no retry ran");
  model.check(results[0].paused && result_if[0].tvalid && !result_if[0].tready,
              "lane 0 no longer stalled when the retry completed");

  step("release lane 0");
  results[0].paused = 0;
  feeder_focus.delete();
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Deletes after pool-full on a fragmented run pool, down to an empty reserve
task automatic test_pool_churn();
  int unsigned shrink[5] = '{41, 42, 44, 45, 47};
  logic [15:0] tag;
  int unsigned next;
  int nodes;
  pool_setup();
  start_feeder();

  step("sparse nodes of eight runs under 10, 20 and 30");
  add_split_node(10);
  add_split_node(20);
  add_split_node(30);

  step("dense nodes of 13 and 21 runs under 40 to 55");
  for (int first = 40; first < 56; first++)
    add_odd_routes(first, (first % 2 == 0) ? 6 : 10, "churn setup");

  step("churn: empty every third dense node and regrow some");
  for (int first = 40; first < 56; first += 3) begin
    for (int route = 0; route < ((first % 2 == 0) ? 6 : 10); route++) begin
      delete_and_wait(first, 2 * route + 1, 0, 16, tag);
      expect_code(tag, CODE_NONE, 0, $sformatf("churn: delete %0d.%0d/16", first, 2 * route + 1));
    end
  end
  for (int first = 40; first < 56; first += 6) add_odd_routes(first, 7, "churn regrow");

  step("fill the level-1 run pool");
  fill_level1_runs(60, next, nodes);
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("deletes that keep a dense node's order take the reserve");
  foreach (shrink[i]) begin
    int unsigned count;
    count = (shrink[i] % 2 == 0) ? 6 : 10;
    delete_and_wait(shrink[i], 2 * count - 1, 0, 16, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.%0d/16", shrink[i], 2 * count - 1));
  end

  step("run-splitting deletes under 10, 20 and 30 turn eight runs into ten");
  for (int first = 10; first <= 30; first += 10) begin
    feeder_focus = '{'{1, FAMILY_IPV4, 8, ipv4(first, 0, 0, 0)}};
    feeder_focus_percent = 80;
    delete_and_wait(first, 2, 0, 16, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.2.0.0/16", first));
    wait_limbo();
  end
  feeder_focus.delete();
  feeder_focus_percent = 70;
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// A delete waits for limbo to refill the reserve that the previous delete took
// The nodes hold 16 runs, so each one is a single head block of order 4. The
// delete of a middle /16 leaves a miss between two other next hops and keeps
// 16 runs, so every delete needs one 16-word block and gives one back.
task automatic test_pool_refill();
  localparam int unsigned NODE_RUNS = 16;
  logic [15:0] tags[$];
  logic [15:0] first_tag;
  logic [15:0] second_tag;
  int unsigned next;
  int nodes;
  int head;
  int tail;
  pool_setup();
  start_feeder();

  // Report the blocks of one node
  run_array_orders(NODE_RUNS, head, tail);
  step($sformatf("a node of %0d runs is a head of order %0d and %s", NODE_RUNS, head,
                 (tail < 0) ? "no tail" : $sformatf("a tail of order %0d", tail)));

  step($sformatf("dense nodes of %0d runs under 40 to 51", NODE_RUNS));
  for (int first = 40; first < 52; first++) add_adjacent_routes(first, NODE_RUNS - 2, "setup");

  step("fill the level-1 run pool");
  fill_level1_runs(60, next, nodes);
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("two deletes back to back, each needing a block of 16 words");
  clear_counters();
  first_tag  = delete_route(1, FAMILY_IPV4, 16, ipv4(40, 7, 0, 0));
  second_tag = delete_route(1, FAMILY_IPV4, 16, ipv4(41, 7, 0, 0));
  wait_commands();
  expect_code(first_tag, CODE_NONE, 0, "delete 40.7.0.0/16");
  expect_code(second_tag, CODE_NONE, 0, "delete 41.7.0.0/16 after the refill");
  step($sformatf(
       "%0d refused delete requests for level-1 run blocks waited for limbo", refused_delete_runs[1]
       ));
  model.check(refused_delete_runs[1] != 0,
              "the second delete never waited for limbo to refill the reserve");
  wait_limbo();
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("three more deletes queued together, each waiting in turn");
  clear_counters();
  for (int first = 42; first < 45; first++) begin
    tags.push_back(delete_route(1, FAMILY_IPV4, 16, ipv4(first, 7, 0, 0)));
  end
  wait_commands();
  foreach (tags[i]) expect_code(tags[i], CODE_NONE, 0, $sformatf("delete %0d.7.0.0/16", 42 + i));
  step($sformatf(
       "%0d refused delete requests for level-1 run blocks waited for limbo", refused_delete_runs[1]
       ));
  model.check(refused_delete_runs[1] != 0,
              "no queued delete waited for limbo to refill the reserve");
  wait_limbo();
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Deletes that turn sparse nodes dense at pool-full, until the reserve is drained
task automatic test_pool_drain();
  localparam int unsigned SPLIT_NODES = 54;
  logic [15:0] tag;
  occupancy_t earlier;
  occupancy_t later;
  logic [31:0] held_before;
  logic [31:0] held_after;
  logic [1:0] resp;
  int unsigned one_block;
  int unsigned two_blocks;
  int unsigned least;
  int unsigned converted;
  int unsigned grown;
  bit full;
  bit drained;
  pool_setup();
  start_feeder();

  // Count the ten-run arrays a full reserve holds, as one block or as head and tail
  reserve_model_fill();
  one_block = 0;
  while (reserve_model_take($clog2(10))) one_block++;
  reserve_model_fill();
  two_blocks = 0;
  while (reserve_model_take_array(10)) two_blocks++;
  least = (one_block < two_blocks) ? one_block : two_blocks;
  step($sformatf("a full reserve holds %0d ten-run arrays as one block and %0d as head and tail",
                 one_block, two_blocks));

  step($sformatf("sparse nodes of eight runs under 100 to %0d", 100 + SPLIT_NODES - 1));
  for (int first = 100; first < 100 + SPLIT_NODES; first++) add_split_node(first);

  // Grow each node by odd /16s until an add is refused, and stop at a node
  // that cannot turn dense. Few nodes fill the pool, because each one takes
  // about half of what the previous one left.
  step("fill the level-1 run pool with nodes of up to 256 runs");
  full = 0;
  grown = 0;
  for (int first = 160; first < 176 && !full; first++) begin
    bit refused;
    refused = 0;
    for (int route = 0; route < 128 && !refused; route++) begin
      add_and_wait(first, 2 * route + 1, 0, 16, (first + route) % 64, tag);
      if (pool_full(tag)) begin
        refused = 1;
        full = (route <= 4);
        expect_code(tag, CODE_POOL_FULL, 1, $sformatf("fill: add %0d.%0d/16", first, 2 * route + 1));
        step($sformatf("node %0d.0.0.0/8 stopped at %0d runs", first, 2 * route + 1));
      end else begin
        expect_code(tag, CODE_NONE, 0, $sformatf("fill: add %0d.%0d/16", first, 2 * route + 1));
      end
    end
    grown++;
  end
  model.check(full, $sformatf("fill: %0d nodes grew without filling the pool", grown));
  wait_limbo();
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("run-splitting deletes take a head and a tail from the reserve until it is drained");
  converted = 0;
  drained = 0;
  for (int first = 100; first < 100 + SPLIT_NODES && !drained; first++) begin
    read_occupancy(earlier);
    registers.read(REG_RESERVE + 12'(4), held_before, resp);
    feeder_focus = '{'{1, FAMILY_IPV4, 8, ipv4(first, 0, 0, 0)}};
    feeder_focus_percent = 80;
    delete_and_wait(first, 2, 0, 16, tag);
    wait_limbo();
    if (pool_full(tag)) begin
      drained = 1;
      expect_code(tag, CODE_POOL_FULL, 1, $sformatf("delete %0d.2.0.0/16", first));
      read_occupancy(later);
      compare_occupancy(earlier, later, $sformatf("after the refused delete %0d.2.0.0/16", first));
      registers.read(REG_RESERVE + 12'(4), held_after, resp);
      step($sformatf("delete %0d.2.0.0/16 refused with %0d reserve words, RESERVE[1] then %0d",
                     first, held_before[31:16], held_after[31:16]));
      model.check(held_after == held_before, $sformatf(
                  "RESERVE[1] changed from %08h to %08h by the refused delete", held_before, held_after));
      model.check(int'(held_before[31:16]) < 16, $sformatf(
                  "delete refused with %0d reserve words, which hold any ten-run array",
                  held_before[31:16]));
    end else begin
      expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.2.0.0/16", first));
      converted++;
      if (converted == 1) begin
        registers.read(REG_RESERVE + 12'(4), held_after, resp);
        step($sformatf("RESERVE[1] reads %0d words after the first conversion", held_after[31:16]));
        model.check(held_after[31:16] < 16'(POOL_RUN_RESERVE),
                    "the first conversion at pool-full did not take from the reserve");
      end
    end
  end
  step($sformatf("%0d conversions completed before the reserve was drained", converted));
  model.check(drained, $sformatf("reserve not drained by %0d conversions", SPLIT_NODES));
  model.check(converted >= least, $sformatf(
              "only %0d conversions completed, a full reserve holds %0d", converted, least));
  feeder_focus.delete();
  feeder_focus_percent = 70;
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Refused route commands that leave every lookup and register as they were
// Pool depths of the small-pool build: level 1 has 64 nodes and level 2 has
// 32 nodes, each level 1,024 run words.
localparam int unsigned SMALL_LEVEL2_NODES = 32;

task automatic refused_setup();
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {32'hB0B0_0000 + hop, 32'(hop)}));
  void'(barrier());
  wait_commands();
  pool_watch_on = 1;
  model.allow_capacity_errors = 1;
endtask

// Compare the reserve of levels 1 and 2 with the values read before
task automatic check_reserves_kept(logic [31:0] kept[2], string what);
  for (int level = 1; level <= 2; level++) begin
    logic [31:0] value;
    logic [1:0] resp;
    registers.read(REG_RESERVE + 12'(4 * level), value, resp);
    model.check(value == kept[level-1] && resp == RESP_OKAY, $sformatf(
                "%s: RESERVE[%0d] %08h before, %08h after, resp %0d",
                what,
                level,
                kept[level-1],
                value,
                resp
                ));
  end
endtask

// IPv6 adds refused at level 2 after IPv4 routes took every level-2 node
task automatic test_pool_v6_path();
  logic [127:0] v6_prefix[3] = '{
      {40'h2001_0db8_aa, 88'd0},
      {32'h2001_0db8, 96'd0},
      {24'h2001_0d, 104'd0}
  };
  int unsigned v6_length[3] = '{40, 32, 24};
  logic [15:0] tag;
  occupancy_t earlier;
  occupancy_t later;
  logic [31:0] kept[2];
  logic [1:0] resp;
  bit full;
  refused_setup();
  start_feeder();

  step("fill the level-2 node pool with one IPv4 /24 under each /16");
  full = 0;
  for (int second = 1; second < 1 + SMALL_LEVEL2_NODES && !full; second++) begin
    add_and_wait(1, second, 1, 24, second % 64, tag);
    if (pool_full(tag)) full = 1;
    else expect_code(tag, CODE_NONE, 0, $sformatf("fill: add 1.%0d.1.0/24", second));
  end
  expect_code(tag, CODE_POOL_FULL, 2, "fill: last add");
  void'(add_route(1, FAMILY_IPV6, 16, {16'h2001, 112'd0}, hop_target(3)));
  wait_commands();
  wait_limbo();
  read_occupancy(earlier);
  registers.read(REG_RESERVE + 12'(4), kept[0], resp);
  registers.read(REG_RESERVE + 12'(8), kept[1], resp);
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);
  check_reserve_register(2, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("IPv6 adds whose paths need a level-2 node");
  feeder_focus = '{'{1, FAMILY_IPV6, 16, {16'h2001, 112'd0}}, '{1, FAMILY_IPV6, 40, v6_prefix[0]}};
  feeder_focus_percent = 90;
  foreach (v6_prefix[i]) begin
    tag = add_route(1, FAMILY_IPV6, v6_length[i], v6_prefix[i], hop_target(40 + i));
    wait_commands();
    expect_code(tag, CODE_POOL_FULL, 2, $sformatf("add %h/%0d", v6_prefix[i], v6_length[i]));
  end
  tag = add_route(7, FAMILY_IPV6, 48, {48'h2001_0db8_0007, 80'd0}, hop_target(44));
  wait_commands();
  expect_code(tag, CODE_POOL_FULL, 2, "add 2001:db8:7::/48 in an empty VRF");
  repeat (500) @(negedge clk);
  stop_feeder();
  probe_routes();
  wait_limbo();
  read_occupancy(later);
  compare_occupancy(earlier, later, "after the refused IPv6 adds");
  check_reserves_kept(kept, "after the refused IPv6 adds");
  check_reserve_register(2, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("an IPv6 add that needs no level-2 node still succeeds");
  tag = add_route(1, FAMILY_IPV6, 8, {8'h30, 120'd0}, hop_target(45));
  wait_commands();
  expect_code(tag, CODE_NONE, 0, "add 3000::/8");
  probe_routes();
  feeder_focus.delete();
  feeder_focus_percent = 70;
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// A run-splitting delete that needs a 32-word head, refused once the reserve
// holds less than 32 words
// The node under 90.0.0.0/8 holds x.1/16 to x.27/16 on odd second bytes and
// x.28/16 to x.30/16 on one next hop, 30 runs in a 16-word head and a 16-word
// tail. Deleting x.29/16 splits the last run and gives 32 runs, one block of
// 32 words. Sparse nodes of eight runs turned dense by deletes drain the
// reserve first, because the sparse nodes they replace return no run block.
task automatic test_pool_split32();
  localparam int unsigned SPLIT_NODES = 54;
  logic [15:0] tag;
  occupancy_t earlier;
  occupancy_t later;
  logic [31:0] kept[2];
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned converted;
  bit full;
  refused_setup();
  start_feeder();

  step("a dense node of 30 runs under 90.0.0.0/8");
  for (int second = 1; second <= 27; second += 2) begin
    add_and_wait(90, second, 0, 16, 1 + second / 2, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("add 90.%0d.0.0/16", second));
  end
  for (int second = 28; second <= 30; second++) begin
    add_and_wait(90, second, 0, 16, 50, tag);
    expect_code(tag, CODE_NONE, 0, $sformatf("add 90.%0d.0.0/16", second));
  end

  step($sformatf("sparse nodes of eight runs under 100 to %0d", 100 + SPLIT_NODES - 1));
  for (int first = 100; first < 100 + SPLIT_NODES; first++) add_split_node(first);

  step("fill the level-1 run pool with nodes of up to 256 runs");
  full = 0;
  for (int first = 160; first < 176 && !full; first++) begin
    bit refused;
    refused = 0;
    for (int route = 0; route < 128 && !refused; route++) begin
      add_and_wait(first, 2 * route + 1, 0, 16, (first + route) % 64, tag);
      if (pool_full(tag)) begin
        refused = 1;
        full = (route <= 4);
        expect_code(tag, CODE_POOL_FULL, 1, $sformatf("fill: add %0d.%0d/16", first, 2 * route + 1));
      end else
        expect_code(tag, CODE_NONE, 0, $sformatf("fill: add %0d.%0d/16", first, 2 * route + 1));
    end
  end
  model.check(full, "fill: the level-1 run pool did not fill");
  wait_limbo();
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("deletes that turn sparse nodes dense until the reserve holds less than 32 words");
  converted = 0;
  value = {16'(POOL_RUN_RESERVE), 16'(POOL_NODE_RESERVE)};
  for (int first = 100; first < 100 + SPLIT_NODES && value[31:16] >= 32; first++) begin
    delete_and_wait(first, 2, 0, 16, tag);
    wait_limbo();
    expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.2.0.0/16", first));
    registers.read(REG_RESERVE + 12'(4), value, resp);
    converted++;
  end
  step($sformatf("%0d conversions, RESERVE[1] reads %0d words", converted, value[31:16]));
  model.check(value[31:16] < 32, $sformatf(
              "RESERVE[1] still holds %0d words after %0d conversions", value[31:16], converted));

  step("delete 90.29.0.0/16, which needs a 32-word block");
  read_occupancy(earlier);
  registers.read(REG_RESERVE + 12'(4), kept[0], resp);
  registers.read(REG_RESERVE + 12'(8), kept[1], resp);
  feeder_focus = '{'{1, FAMILY_IPV4, 8, ipv4(90, 0, 0, 0)}};
  feeder_focus_percent = 90;
  delete_and_wait(90, 29, 0, 16, tag);
  expect_code(tag, CODE_POOL_FULL, 1, "delete 90.29.0.0/16");
  repeat (500) @(negedge clk);
  stop_feeder();
  probe_routes();
  wait_limbo();
  read_occupancy(later);
  compare_occupancy(earlier, later, "after the refused delete 90.29.0.0/16");
  check_reserves_kept(kept, "after the refused delete 90.29.0.0/16");
  feeder_focus.delete();
  feeder_focus_percent = 70;
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Level-2 nodes under 2.0.0.0/8 for the level-2 drain, one per second byte
// A node of 2 m - 1 runs just below three times a power of two grows by a
// third of its run words when a delete splits its first run, because the
// tail block doubles. Such nodes fill the run pool in fewer nodes than
// sparse nodes turned dense, which the 32 level-2 nodes could not do alone.
localparam int unsigned SMALL_RUN_WORDS = 1024;
localparam int unsigned DRAIN_FIRST = 2;
localparam int unsigned DRAIN_TARGET = 1;
localparam int unsigned DRAIN_ENTRY = 2;
localparam int unsigned DRAIN_SPARSE_FIRST = 8;
localparam int unsigned DRAIN_LAST = 30;
int drain_hop[SMALL_LEVEL2_NODES][256];

function automatic int unsigned drain_runs(int unsigned second);
  int unsigned runs = 1;
  for (int entry = 1; entry < 256; entry++)
    if (drain_hop[second][entry] != drain_hop[second][entry-1]) runs++;
  return runs;
endfunction

// Run words of a node, none while it is sparse
function automatic int unsigned array_words(int unsigned runs);
  int head;
  int tail;
  if (runs <= 8) return 0;
  run_array_orders(runs, head, tail);
  return (1 << head) + ((tail < 0) ? 0 : (1 << tail));
endfunction

// Runs of a node after the delete of its entry 2
function automatic int unsigned drain_runs_after(int unsigned second);
  int kept;
  int unsigned runs;
  kept = drain_hop[second][DRAIN_ENTRY];
  drain_hop[second][DRAIN_ENTRY] = -1;
  runs = drain_runs(second);
  drain_hop[second][DRAIN_ENTRY] = kept;
  return runs;
endfunction

function automatic int unsigned drain_nodes();
  int unsigned nodes = 0;
  for (int second = 1; second < SMALL_LEVEL2_NODES; second++) begin
    bit used = 0;
    for (int entry = 0; entry < 256; entry++) if (drain_hop[second][entry] != -1) used = 1;
    if (used) nodes++;
  end
  return nodes;
endfunction

function automatic int unsigned drain_words();
  int unsigned words = 0;
  for (int second = 1; second < SMALL_LEVEL2_NODES; second++)
    words += array_words(drain_runs(second));
  return words;
endfunction

// Add one /24 of a drain node, and record it when it succeeds
task automatic drain_add(int unsigned second, int unsigned entry, int unsigned hop,
                         output bit refused);
  logic [15:0] tag;
  string what;
  what = $sformatf("add %0d.%0d.%0d.0/24", DRAIN_FIRST, second, entry);
  add_and_wait(DRAIN_FIRST, second, entry, 24, hop, tag);
  refused = pool_full(tag);
  if (refused) expect_code(tag, CODE_POOL_FULL, 2, what);
  else begin
    expect_code(tag, CODE_NONE, 0, what);
    drain_hop[second][entry] = hop;
  end
endtask

// Entries 1 to 3 on one next hop, then every odd entry up to 2 m - 1
task automatic add_drain_node(int unsigned second, int unsigned pairs);
  bit refused;
  int unsigned runs;
  string note;
  refused = 0;
  for (int entry = 1; entry <= 3 && !refused; entry++)
    drain_add(second, entry, second % 64, refused);
  for (int entry = 5; entry < 2 * pairs && !refused; entry += 2)
    drain_add(second, entry, (second + entry) % 64, refused);
  runs = drain_runs(second);
  note = "";
  if (refused) note = ", stopped by Pool full";
  step($sformatf("node %0d.%0d.0.0/16 holds %0d runs in %0d words%s", DRAIN_FIRST, second, runs,
                 array_words(runs), note));
endtask

// Eight runs with entries 1 to 3 on one next hop
task automatic add_drain_sparse(int unsigned second);
  int unsigned entry[6] = '{1, 2, 3, 10, 20, 255};
  int unsigned hop[6] = '{5, 5, 5, 6, 7, 8};
  bit refused;
  refused = 0;
  foreach (entry[i]) if (!refused) drain_add(second, entry[i], hop[i], refused);
endtask

// Check a refused delete of entry 2 and everything it must leave unchanged
task automatic check_refused_drain(int unsigned second, logic [15:0] tag, occupancy_t earlier,
                                   logic [31:0] kept[2]);
  occupancy_t later;
  int unsigned runs;
  string what;
  what = $sformatf("delete %0d.%0d.%0d.0/24", DRAIN_FIRST, second, DRAIN_ENTRY);
  runs = drain_runs_after(second);
  expect_code(tag, CODE_POOL_FULL, 2, what);
  step($sformatf("%s refused, it needed %0d runs in %0d words with RESERVE[2] at %0d words",
                 what, runs, array_words(runs), kept[1][31:16]));

  // Check that the held reserve blocks cannot hold the new array
  foreach (reserve_model[order]) reserve_model[order] = kept[1][16+order];
  model.check(!reserve_model_take_array(runs), $sformatf(
              "%s: a reserve of %0d words holds the %0d-run array", what, kept[1][31:16], runs));

  // Probe every route, the refused one included
  installed.push_back('{1, FAMILY_IPV4, 24, ipv4(DRAIN_FIRST, second, DRAIN_ENTRY, 0)});
  repeat (500) @(negedge clk);
  stop_feeder();
  probe_routes();

  // Compare the registers after limbo has drained
  wait_limbo();
  read_occupancy(later);
  compare_occupancy(earlier, later, $sformatf("after the refused %s", what));
  check_reserves_kept(kept, $sformatf("after the refused %s", what));
endtask

// A delete refused at level 2 once the level-2 reserve is drained
task automatic test_pool_drain_level2();
  // Node of 2 m - 1 runs for each second byte below the sparse nodes
  int unsigned pairs[DRAIN_SPARSE_FIRST] = '{0, 96, 48, 48, 24, 12, 12, 6};
  logic [15:0] tag;
  occupancy_t start;
  occupancy_t earlier;
  occupancy_t later;
  logic [31:0] kept[2];
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned need;
  int unsigned deleted;
  bit refused;
  refused_setup();
  foreach (drain_hop[second, entry]) drain_hop[second][entry] = -1;
  start_feeder();
  read_occupancy(start);
  check_reserve_register(2, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  step("dense nodes just below a doubling tail under 2.1/16 to 2.7/16");
  for (int second = 1; second < DRAIN_SPARSE_FIRST; second++) add_drain_node(second, pairs[second]);

  step($sformatf("sparse nodes of eight runs under 2.%0d/16 to 2.%0d/16", DRAIN_SPARSE_FIRST,
                 DRAIN_LAST));
  for (int second = DRAIN_SPARSE_FIRST; second <= DRAIN_LAST; second++) add_drain_sparse(second);

  // Compare the occupancy with the nodes built
  wait_limbo();
  read_occupancy(later);
  step($sformatf("NODE_USED[2] reads %0d and RUN_USED[2] %0d, expected %0d nodes and %0d words",
                 later.node_used[2], later.run_used[2], start.node_used[2] + drain_nodes(),
                 start.run_used[2] + drain_words()));
  model.check(later.node_used[2] == start.node_used[2] + drain_nodes(), $sformatf(
              "NODE_USED[2] after the build: expected %0d, seen %0d",
              start.node_used[2] + drain_nodes(), later.node_used[2]));
  model.check(later.run_used[2] == start.run_used[2] + drain_words(), $sformatf(
              "RUN_USED[2] after the build: expected %0d, seen %0d",
              start.run_used[2] + drain_words(), later.run_used[2]));
  check_reserve_register(2, POOL_NODE_RESERVE, POOL_RUN_RESERVE);

  // Split the first run of each node until the pool cannot hold the new
  // array of 2.1/16 even with every reserve word. Each delete must add
  // exactly its growth to RUN_USED[2].
  need = array_words(drain_runs_after(DRAIN_TARGET));
  step($sformatf("run-splitting deletes until fewer than %0d level-2 words are left", need));
  refused = 0;
  deleted = 0;
  for (int second = DRAIN_TARGET + 1; second <= DRAIN_LAST && !refused; second++) begin
    int unsigned growth;
    read_occupancy(earlier);
    if (SMALL_RUN_WORDS - earlier.run_used[2] < need) break;
    registers.read(REG_RESERVE + 12'(4), kept[0], resp);
    registers.read(REG_RESERVE + 12'(8), kept[1], resp);
    growth = array_words(drain_runs_after(second)) - array_words(drain_runs(second));
    feeder_focus = '{'{1, FAMILY_IPV4, 16, ipv4(DRAIN_FIRST, second, 0, 0)}};
    feeder_focus_percent = 80;
    delete_and_wait(DRAIN_FIRST, second, DRAIN_ENTRY, 24, tag);
    wait_limbo();
    if (pool_full(tag)) begin
      refused = 1;
      check_refused_drain(second, tag, earlier, kept);
    end else begin
      expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.%0d.%0d.0/24", DRAIN_FIRST, second,
                                               DRAIN_ENTRY));
      drain_hop[second][DRAIN_ENTRY] = -1;
      deleted++;
      read_occupancy(later);
      registers.read(REG_RESERVE + 12'(8), value, resp);
      step($sformatf("node 2.%0d/16 grew by %0d words, RUN_USED[2] %0d, RESERVE[2] %0d words",
                     second, growth, later.run_used[2], value[31:16]));
      model.check(later.run_used[2] == earlier.run_used[2] + growth, $sformatf(
                  "delete 2.%0d.2.0/24: RUN_USED[2] expected %0d, seen %0d",
                  second, earlier.run_used[2] + growth, later.run_used[2]));
    end
  end

  // Delete entry 2 of 2.1/16, which needs two blocks of 128 words
  if (!refused) begin
    read_occupancy(earlier);
    registers.read(REG_RESERVE + 12'(4), kept[0], resp);
    registers.read(REG_RESERVE + 12'(8), kept[1], resp);
    step($sformatf("%0d deletes done, RUN_USED[2] %0d and RESERVE[2] %0d, %0d words not in use",
                   deleted, earlier.run_used[2], kept[1][31:16],
                   SMALL_RUN_WORDS - earlier.run_used[2]));
    model.check(kept[1][31:16] < 16'(POOL_RUN_RESERVE),
                "the deletes did not take from the level-2 reserve");
    feeder_focus = '{'{1, FAMILY_IPV4, 16, ipv4(DRAIN_FIRST, DRAIN_TARGET, 0, 0)}};
    feeder_focus_percent = 90;
    delete_and_wait(DRAIN_FIRST, DRAIN_TARGET, DRAIN_ENTRY, 24, tag);
    check_refused_drain(DRAIN_TARGET, tag, earlier, kept);
  end
  feeder_focus.delete();
  feeder_focus_percent = 70;

  // Delete every route, the sparse nodes first, and look for leaked blocks
  step("delete every route");
  start_feeder();
  for (int second = DRAIN_LAST; second >= 1; second--) begin
    for (int entry = 0; entry < 256; entry++) begin
      if (drain_hop[second][entry] != -1) begin
        delete_and_wait(DRAIN_FIRST, second, entry, 24, tag);
        expect_code(tag, CODE_NONE, 0, $sformatf("delete %0d.%0d.%0d.0/24", DRAIN_FIRST, second,
                                                 entry));
        drain_hop[second][entry] = -1;
      end
    end
  end
  wait_limbo();
  read_occupancy(later);
  compare_occupancy(start, later, "after every route was deleted");
  check_reserve_register(1, POOL_NODE_RESERVE, POOL_RUN_RESERVE);
  check_reserve_register(2, POOL_NODE_RESERVE, POOL_RUN_RESERVE);
  stop_feeder();
  probe_routes();
  model.allow_capacity_errors = 0;
  pool_watch_on = 0;
endtask

// Small-pool tests
`GR_TEST("pool_exhaust", test_pool_exhaust())
`GR_TEST("pool_limbo", test_pool_limbo())
`GR_TEST("pool_churn", test_pool_churn())
`GR_TEST("pool_refill", test_pool_refill())
`GR_TEST("pool_drain", test_pool_drain())
`GR_TEST("pool_v6_path", test_pool_v6_path())
`GR_TEST("pool_split32", test_pool_split32())
`GR_TEST("pool_drain_level2", test_pool_drain_level2())
