// Rebuilder test cases, included in the testbench module

cpl_t last_cpl;

function automatic bit root_valid(int vrf, bit family);
  root_ext_t ext;
  ext = u_pool.get_root(longint'(root_of(vrf, family)));
  return ext.node_valid;
endfunction

// Nodes reachable from one root
function automatic int count_nodes(int level, node_t node);
  int total;
  total = 1;
  for (int entry = 0; entry < FANOUT; entry++) begin
    run_t run;
    if (node_is_sparse(node)) begin
      int index;
      index = 0;
      for (int candidate = 1; candidate <= int'(sparse_last(node)); candidate++) begin
        if (int'(sparse_start(node, candidate)) <= entry) index = candidate;
      end
      run = sparse_run(node, index);
    end else begin
      int count;
      count = 0;
      for (int bit_index = 0; bit_index <= entry; bit_index++) begin
        count += int'(dense_bitmap(node) [bit_index]);
      end
      run = u_pool.get_run(level, longint'(dense_run_addr(node, STRIDE'(count - 1))));
    end
    if (run.child) begin
      total += count_nodes(level + 1, u_pool.get_node(level + 1, longint'(run_as_child(run))));
    end
  end
  return total;
endfunction

function automatic int vrf_nodes(int vrf, bit family);
  if (!root_valid(vrf, family)) return 0;
  return count_nodes(0, u_pool.get_node(0, longint'(root_of(vrf, family))));
endfunction

// Send a command and keep its completion
task automatic raw_cmd(input opcode_e opcode, input int vrf, input bit family, input int len,
                       input addr_t prefix, input target_t target, input int cover_len);
  send(opcode, vrf, family, len, prefix, target, cover_len, last_cpl);
endtask

function automatic int total_nodes();
  int total;
  total = 0;
  for (int level = 0; level < LEVELS; level++) total += level_nodes(level);
  return total;
endfunction

function automatic int total_runs();
  int total;
  total = 0;
  for (int level = 0; level < LEVELS; level++) total += level_runs(level);
  return total;
endfunction

// Lookup results at a fixed probe set
function automatic void snapshot(int vrf, bit family, ref lookup_res_t results[$],
                                 ref addr_t probes[$]);
  results.delete();
  foreach (probes[item]) results.push_back(trie_lookup(vrf, family, probes[item]));
endfunction

function automatic void compare_snapshot(int vrf, bit family, ref lookup_res_t baseline[$],
                                         ref addr_t probes[$]);
  foreach (probes[item]) begin
    lookup_res_t now;
    now = trie_lookup(vrf, family, probes[item]);
    if (!same_result(now, baseline[item])) begin
      test_errors++;
      if (test_errors < 10) $display("  image changed at %h", probes[item]);
    end
  end
endfunction

// Wait for limbo to drain so occupancy is stable
task automatic drain_limbo();
  int quiet;
  quiet = 0;
  while (quiet < 8) begin
    @(negedge clk);
    quiet = alloc_if.limbo_empty ? quiet + 1 : 0;
  end
endtask

task automatic t_levels_v4();
  int vrf;
  addr_t prefixes[$];
  int lens[$];
  vrf = 1;
  begin_test("levels_v4");
  prefixes = '{
      v4(10, 0, 0, 0),
      v4(10, 1, 0, 0),
      v4(10, 1, 2, 0),
      v4(10, 1, 2, 3),
      v4(10, 1, 2, 128),
      v4(10, 16, 0, 0),
      v4(10, 1, 64, 0),
      v4(10, 1, 2, 16),
      v4(192, 168, 0, 0),
      v4(128, 0, 0, 0)
  };
  lens = '{8, 16, 24, 32, 25, 12, 18, 28, 16, 1};
  foreach (prefixes[item]) begin
    add_route(vrf, 0, lens[item], prefixes[item], nh(item + 1));
    check_vrf(vrf, 0, -1);
  end
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(77));
  check_vrf(vrf, 0, -1);
  audit_all();
  foreach (prefixes[item]) begin
    int pick;
    pick = (item * 7) % prefixes.size();
    del_route(vrf, 0, lens[pick], prefixes[pick], 0);
    check_vrf(vrf, 0, -1);
    foreach (prefixes[other]) check_prefix(vrf, 0, lens[other], prefixes[other]);
  end
  drain_limbo();
  audit_all();
  if (root_valid(vrf, 0)) begin
    test_errors++;
    $display("  root still valid after every route was deleted");
  end
  if (total_nodes() != 0 || total_runs() != 0) begin
    test_errors++;
    $display("  %0d nodes and %0d run words left", total_nodes(), total_runs());
  end
  end_test("levels_v4");
endtask

task automatic t_levels_v6();
  int vrf;
  addr_t prefixes[$];
  int lens[$];
  vrf = 2;
  begin_test("levels_v6");
  prefixes = '{
      v6(16'h2001, 16'h0db8, 0),
      v6(16'h2001, 16'h0db8, 16'h0001),
      v6(16'h2001, 16'h0db8, 16'h0001, 16'h0002),
      v6(16'h2001, 0, 0),
      {16'h2001, 16'h0db8, 16'h0001, 16'h0002, 64'h0000_0000_0000_0001},
      {16'h2001, 16'h0db8, 16'h0001, 16'h0002, 64'h0000_0000_0000_0000},
      v6(16'h2001, 16'h0db8, 16'h0001, 16'h0300),
      v6(16'h2000, 0, 0),
      {16'h2001, 16'h0db8, 16'h0001, 16'h0002, 64'h1234_5678_0000_0000},
      v6(16'hfe80, 0, 0)
  };
  lens = '{32, 48, 64, 16, 128, 127, 56, 3, 100, 10};
  foreach (prefixes[item]) begin
    add_route(vrf, 1, lens[item], prefixes[item], nh(100 + item));
    check_vrf(vrf, 1, -1);
  end
  audit_all();
  foreach (prefixes[item]) begin
    int pick;
    pick = (item * 3) % prefixes.size();
    del_route(vrf, 1, lens[pick], prefixes[pick], 0);
    check_vrf(vrf, 1, -1);
    foreach (prefixes[other]) check_prefix(vrf, 1, lens[other], prefixes[other]);
  end
  drain_limbo();
  audit_all();
  end_test("levels_v6");
endtask

task automatic t_default();
  int vrf;
  vrf = 3;
  begin_test("vrf_default");
  del_route(vrf, 0, 0, '0, 1);
  add_route(vrf, 0, 0, '0, nh(9));
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 0, '0, nh(10));
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(11));
  add_route(vrf, 0, 24, v4(10, 2, 3, 0), nh(12));
  add_route(vrf, 1, 0, '0, nh(13));
  add_route(vrf, 1, 128, '1, nh(14));
  check_vrf(vrf, 0, -1);
  check_vrf(vrf, 1, -1);
  del_route(vrf, 0, 0, '0, 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 8, v4(10, 0, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 1, 128, '1, 0);
  check_vrf(vrf, 1, -1);
  del_route(vrf, 1, 0, '0, 0);
  check_vrf(vrf, 1, -1);
  del_route(vrf, 1, 0, '0, 1);
  audit_all();
  end_test("vrf_default");
endtask

task automatic t_root_swap();
  int vrf;
  vrf = 4;
  begin_test("root_swap");
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(1));
  add_route(vrf, 0, 1, v4(0, 0, 0, 0), nh(2));
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 1, v4(128, 0, 0, 0), nh(3));
  check_vrf(vrf, 0, -1);
  for (int item = 0; item < 12; item++) begin
    add_route(vrf, 0, 8, v4(20 * item + 3, 0, 0, 0), nh(20 + item));
  end
  check_vrf(vrf, 0, -1);
  audit_all();
  if (node_is_sparse(u_pool.get_node(0, longint'(root_of(vrf, 0))))) begin
    test_errors++;
    $display("  root node should be dense");
  end
  for (int item = 0; item < 12; item++) begin
    del_route(vrf, 0, 8, v4(20 * item + 3, 0, 0, 0), 0);
    check_vrf(vrf, 0, -1);
  end
  del_route(vrf, 0, 1, v4(0, 0, 0, 0), 0);
  del_route(vrf, 0, 1, v4(128, 0, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 24, v4(10, 1, 2, 0), 0);
  check_vrf(vrf, 0, -1);
  if (root_valid(vrf, 0)) begin
    test_errors++;
    $display("  root still valid after every route was deleted");
  end
  drain_limbo();
  audit_all();
  end_test("root_swap");
endtask

task automatic t_collapse();
  int vrf;
  vrf = 5;
  begin_test("collapse");
  add_route(vrf, 0, 17, v4(10, 1, 0, 0), nh(5));
  add_route(vrf, 0, 17, v4(10, 1, 128, 0), nh(5));
  check_vrf(vrf, 0, -1);
  audit_all();
  del_route(vrf, 0, 17, v4(10, 1, 128, 0), 0);
  check_vrf(vrf, 0, -1);
  check_addr(vrf, 0, v4(10, 1, 200, 1));
  del_route(vrf, 0, 17, v4(10, 1, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  if (root_valid(vrf, 0)) begin
    test_errors++;
    $display("  empty root did not collapse");
  end
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(6));
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(7));
  del_route(vrf, 0, 24, v4(10, 1, 2, 0), 0);
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  if (vrf_nodes(vrf, 0) != 1) begin
    test_errors++;
    $display("  nodes under a uniform /8 did not collapse");
  end
  end_test("collapse");
endtask

task automatic t_no_change();
  int vrf;
  int writes;
  vrf = 6;
  begin_test("no_change");
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(1));
  writes = u_pool.writes;
  del_route(vrf, 0, 24, v4(10, 1, 3, 0), 1);
  del_route(vrf, 0, 32, v4(10, 1, 2, 5), 1);
  del_route(vrf, 0, 8, v4(11, 0, 0, 0), 1);
  del_route(vrf, 0, 23, v4(10, 1, 2, 0), 1);
  del_route(vrf + 1, 1, 48, v6(16'h2001, 16'h0db8, 16'h0001), 1);
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(1));
  if (u_pool.writes != writes) begin
    test_errors++;
    $display("  %0d table writes by commands that change nothing", u_pool.writes - writes);
  end
  check_vrf(vrf, 0, -1);
  end_test("no_change");
endtask

task automatic t_push();
  int vrf;
  vrf = 7;
  begin_test("push_into_children");
  for (int item = 0; item < 20; item++) begin
    add_route(vrf, 0, 24, v4(10, item * 11 % 256, item * 37 % 256, 0), nh(200 + item));
    add_route(vrf, 0, 32, v4(10, item * 11 % 256, item * 37 % 256, item), nh(300 + item));
  end
  add_route(vrf, 0, 12, v4(10, 32, 0, 0), nh(9));
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(1));
  check_vrf(vrf, 0, -1);
  $display("  push of a /8 over %0d routes took %0d cycles", route_list.size(), last_cycles);
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(2));
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 8, v4(10, 0, 0, 0), 0);
  $display("  delete of the /8 took %0d cycles", last_cycles);
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 0, '0, nh(3));
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(4));
  del_route(vrf, 0, 12, v4(10, 32, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 8, v4(10, 0, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("push_into_children");
endtask

task automatic t_dense_sparse();
  int vrf;
  vrf = 8;
  begin_test("dense_sparse");
  for (int item = 0; item < 12; item++) begin
    add_route(vrf, 0, 24, v4(10, 1, item * 2, 0), nh(item + 1));
  end
  check_vrf(vrf, 0, -1);
  audit_all();
  for (int item = 0; item < 10; item++) begin
    del_route(vrf, 0, 24, v4(10, 1, item * 2, 0), 0);
    check_vrf(vrf, 0, -1);
  end
  for (int item = 0; item < 10; item++) begin
    add_route(vrf, 0, 24, v4(10, 1, item * 2, 0), nh(item + 50));
    check_vrf(vrf, 0, -1);
  end
  add_route(vrf, 0, 16, v4(10, 1, 0, 0), nh(99));
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("dense_sparse");
endtask

`ifdef GR_TB_ALLOC_MODEL
task automatic t_pool_full();
  int vrf;
  int nodes;
  int runs;
  addr_t probes[$];
  lookup_res_t baseline[$];
  vrf = 9;
  begin_test("pool_full");
  for (int item = 0; item < 10; item++) begin
    add_route(vrf, 0, 24, v4(10, 1, item * 2, 0), nh(item + 1));
  end
  add_route(vrf, 0, 32, v4(10, 1, 4, 9), nh(40));
  drain_limbo();
  for (int item = 0; item < 200; item++) probes.push_back(v4(10, 1, item % 24, item));
  snapshot(vrf, 0, baseline, probes);
  nodes = total_nodes();
  runs = total_runs();

  // Node pool of level 3 is full
  u_alloc.node_limit[3] = u_alloc.node_used[3];
  raw_cmd(OP_ROUTE_ADD, vrf, 0, 32, v4(10, 1, 6, 1), nh(41), 0);
  if (last_cpl.code != ERR_POOL_FULL || last_cpl.level != 3) begin
    test_errors++;
    $display("  expected pool full at level 3, got code %0d level %0d", last_cpl.code,
             last_cpl.level);
  end
  compare_snapshot(vrf, 0, baseline, probes);
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy changed by a failed add");
  end

  // A delete still works after the failed add
  del_route(vrf, 0, 24, v4(10, 1, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  u_alloc.node_limit[3] = 1 << 30;

  // Run pool of level 2 is full while the node turns dense
  drain_limbo();
  snapshot(vrf, 0, baseline, probes);
  nodes = total_nodes();
  runs = total_runs();
  u_alloc.run_limit[2] = u_alloc.run_used[2];
  raw_cmd(OP_ROUTE_ADD, vrf, 0, 24, v4(10, 1, 0, 0), nh(1), 0);
  if (last_cpl.code != ERR_POOL_FULL || last_cpl.level != 2) begin
    test_errors++;
    $display("  expected pool full at level 2, got code %0d level %0d", last_cpl.code,
             last_cpl.level);
  end
  compare_snapshot(vrf, 0, baseline, probes);
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy changed by a failed add");
  end
  u_alloc.run_limit[2] = 1 << 30;
  add_route(vrf, 0, 24, v4(10, 1, 0, 0), nh(1));
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("pool_full");
endtask

task automatic t_limbo_retry();
  int vrf;
  vrf = 11;
  begin_test("limbo_retry");
  u_alloc.limbo_cycles = 300;
  add_route(vrf, 0, 24, v4(10, 1, 2, 0), nh(1));
  add_route(vrf, 0, 24, v4(10, 2, 2, 0), nh(1));
  drain_limbo();
  add_route(vrf, 0, 24, v4(10, 1, 3, 0), nh(2));
  u_alloc.node_limit[2] = u_alloc.node_used[2];
  add_route(vrf, 0, 24, v4(10, 2, 3, 0), nh(3));
  check_vrf(vrf, 0, -1);
  if (last_cycles < 100) begin
    test_errors++;
    $display("  add did not wait for limbo (%0d cycles)", last_cycles);
  end
  u_alloc.node_limit[2] = u_alloc.node_used[2] - 1;
  raw_cmd(OP_ROUTE_ADD, vrf, 0, 24, v4(10, 2, 4, 0), nh(4), 0);
  if (last_cpl.code != ERR_POOL_FULL) begin
    test_errors++;
    $display("  expected pool full after the retry, got %0d", last_cpl.code);
  end
  u_alloc.node_limit[2] = 1 << 30;
  u_alloc.limbo_cycles  = 40;
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("limbo_retry");
endtask

// Pool full on the shadow path of a change with covered descendants
task automatic t_cover_pool_full();
  int vrf;
  int nodes;
  int runs;
  node_t covered[longint];
  addr_t probes[$];
  lookup_res_t baseline[$];
  vrf = 12;
  begin_test("cover_pool_full");
  for (int item = 0; item < 6; item++) begin
    add_route(vrf, 0, 32, v4(10, 1, 16 + item, item * 7), nh(10 + item));
    add_route(vrf, 0, 28, v4(10, 1, 40 + item * 2, 16), nh(20 + item));
  end
  add_route(vrf, 0, 24, v4(10, 1, 17, 0), nh(30));
  drain_limbo();
  for (int item = 0; item < 200; item++) probes.push_back(v4(10, 1, 12 + item % 40, item));
  snapshot(vrf, 0, baseline, probes);
  nodes = total_nodes();
  runs  = total_runs();
  foreach (u_pool.node_mem[key]) begin
    if ((key >> 32) == 3) covered[key] = u_pool.node_mem[key];
  end

  // Node pool of the depth level is full
  // The depth node's new run block is written before the node allocation
  // fails, so only the covered level-3 nodes are compared word by word.
  u_alloc.node_limit[2] = u_alloc.node_used[2];
  raw_cmd(OP_ROUTE_ADD, vrf, 0, 20, v4(10, 1, 16, 0), nh(41), 0);
  if (last_cpl.code != ERR_POOL_FULL || last_cpl.level != 2) begin
    test_errors++;
    $display("  expected pool full at level 2, got code %0d level %0d", last_cpl.code,
             last_cpl.level);
  end
  foreach (covered[key]) begin
    if (u_pool.node_mem[key] != covered[key]) begin
      test_errors++;
      $display("  node %0d of level 3 written by a refused add", key & 32'hFFFF_FFFF);
    end
  end
  compare_snapshot(vrf, 0, baseline, probes);
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy changed by a refused add");
  end
  u_alloc.node_limit[2] = 1 << 30;

  // The same add succeeds once the pool has room
  add_route(vrf, 0, 20, v4(10, 1, 16, 0), nh(41));
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 20, v4(10, 1, 16, 0), 0);
  check_vrf(vrf, 0, -1);
  drain_limbo();
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy %0d nodes %0d words after add and delete, %0d and %0d before",
             total_nodes(), total_runs(), nodes, runs);
  end
  audit_all();
  end_test("cover_pool_full");
endtask
`endif

// Short prefix over many covered descendants
// The /8 is added and deleted over 1,024 /32 routes. Only the root entry
// is replaced, and every covered leaf is rewritten in place.
task automatic t_cover_large();
  int vrf;
  int nodes;
  int runs;
  vrf = 14;
  begin_test("cover_large");
  for (int second = 0; second < 256; second++) begin
    for (int third = 0; third < 4; third++) begin
      add_route(vrf, 0, 32, v4(10, second, third * 50, second), nh(second * 4 + third));
    end
  end
  add_route(vrf, 0, 12, v4(10, 32, 0, 0), nh(5000));
  $display("  %0d routes under 10.0.0.0/8", route_list.size());
  drain_limbo();
  nodes = total_nodes();
  runs  = total_runs();

  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(1));
  $display("  add of the /8 took %0d cycles", last_cycles);
  check_vrf(vrf, 0, 300);
  add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(2));
  check_vrf(vrf, 0, 300);
  del_route(vrf, 0, 8, v4(10, 0, 0, 0), 0);
  $display("  delete of the /8 took %0d cycles", last_cycles);
  check_vrf(vrf, 0, 300);
  drain_limbo();
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy %0d nodes %0d words, %0d and %0d before", total_nodes(), total_runs(),
             nodes, runs);
  end
  audit_all();
  end_test("cover_large");
endtask

// Directed in-place cases
task automatic t_cover_directed();
  int vrf;
  int writes;
  vrf = 15;
  begin_test("cover_directed");

  // Sparse and dense descendants below a /12 with longer leaves between them
  for (int item = 0; item < 12; item++) begin
    add_route(vrf, 0, 24, v4(10, 20, item * 3, 0), nh(100 + item));
    add_route(vrf, 0, 32, v4(10, 21, 5, item), nh(200 + item % 2));
  end
  add_route(vrf, 0, 14, v4(10, 20, 0, 0), nh(7));
  add_route(vrf, 0, 16, v4(10, 22, 0, 0), nh(8));
  add_route(vrf, 0, 30, v4(10, 23, 1, 4), nh(9));
  add_route(vrf, 0, 12, v4(10, 16, 0, 0), nh(11));
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 13, v4(10, 16, 0, 0), nh(12));
  check_vrf(vrf, 0, -1);
  add_route(vrf, 0, 12, v4(10, 16, 0, 0), nh(13));
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 13, v4(10, 16, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 14, v4(10, 20, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  del_route(vrf, 0, 12, v4(10, 16, 0, 0), 0);
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();

  // A delete of an absent length over covered nodes writes nothing
  writes = u_pool.writes;
  del_route(vrf, 0, 11, v4(10, 0, 0, 0), 1);
  del_route(vrf, 0, 13, v4(10, 16, 0, 0), 1);
  if (u_pool.writes != writes) begin
    test_errors++;
    $display("  %0d table writes by deletes that change nothing", u_pool.writes - writes);
  end

  // IPv6 /3 over /48 and /64 routes, with a default underneath
  add_route(vrf, 1, 0, '0, nh(3));
  for (int item = 0; item < 40; item++) begin
    add_route(vrf, 1, 48, v6(16'h2001, 16'h0db8 + 16'(item % 5), 16'(item)), nh(300 + item));
    add_route(vrf, 1, 64, v6(16'h2001, 16'h0db8, 16'(item), 16'h0001), nh(400 + item));
  end
  add_route(vrf, 1, 32, v6(16'h2001, 16'h0db9, 0), nh(13));
  add_route(vrf, 1, 3, v6(16'h2000, 0, 0), nh(14));
  check_vrf(vrf, 1, -1);
  add_route(vrf, 1, 16, v6(16'h2001, 0, 0), nh(15));
  check_vrf(vrf, 1, -1);
  del_route(vrf, 1, 3, v6(16'h2000, 0, 0), 0);
  check_vrf(vrf, 1, -1);
  del_route(vrf, 1, 16, v6(16'h2001, 0, 0), 0);
  check_vrf(vrf, 1, -1);
  drain_limbo();
  audit_all();
  end_test("cover_directed");
endtask

// Random prefix near a few clusters
function automatic addr_t cluster_prefix(bit family);
  addr_t addr;
  addr = random_addr(family);
  if (family) begin
    addr[127:112] = 16'h2001;
    addr[111:96]  = 16'(16'h0db8 + $urandom_range(3));
    addr[95:88]   = 8'($urandom_range(15));
  end else begin
    addr[31:24] = 8'(10 + $urandom_range(3));
    addr[23:16] = 8'($urandom_range(31));
  end
  return addr;
endfunction

function automatic int random_len(bit family);
  int pick;
  pick = $urandom_range(99);
  if (family) begin
    if (pick < 5) return $urandom_range(1, 31);
    if (pick < 80) return $urandom_range(32, 48);
    if (pick < 95) return $urandom_range(49, 64);
    return $urandom_range(65, 128);
  end
  if (pick < 5) return $urandom_range(1, 15);
  if (pick < 25) return $urandom_range(16, 20);
  if (pick < 90) return $urandom_range(21, 24);
  return $urandom_range(25, 32);
endfunction

task automatic random_mix(input int vrf, input int commands, input int check_every);
  for (int item = 0; item < commands; item++) begin
    bit family;
    family = $urandom_range(1);
    if (route_list.size() > 8 && $urandom_range(99) < 40) begin
      route_key_t key;
      key = route_list[$urandom_range(route_list.size()-1)];
      del_route(int'(key.vrf), key.family, int'(key.len), key.prefix);
      check_prefix(int'(key.vrf), key.family, int'(key.len), key.prefix);
    end else if ($urandom_range(99) < 2) begin
      add_route(vrf, family, 0, '0, nh($urandom_range(1000)));
    end else if ($urandom_range(99) < 2) begin
      del_route(vrf, family, 0, '0);
    end else begin
      int len;
      addr_t prefix;
      len = random_len(family);
      prefix = cluster_prefix(family);
      add_route(vrf, family, len, prefix, nh($urandom_range(60000)));
      check_prefix(vrf, family, len, prefix);
    end
    if (check_every > 0 && item % check_every == check_every - 1) begin
      check_vrf(vrf, 0, 40);
      check_vrf(vrf, 1, 40);
    end
  end
endtask

task automatic t_random(input int seed);
  string name;
  name = $sformatf("random_seed_%0d", seed);
  begin_test(name);
  void'($urandom(seed));
  random_mix(20 + seed % 8, 400, 25);
  drain_limbo();
  audit_all();
  check_vrf(20 + seed % 8, 0, -1);
  check_vrf(20 + seed % 8, 1, -1);
  $display("  %0d routes, %0d nodes audited", route_list.size(), audit_nodes);
  end_test(name);
endtask

// Loaded table, then churn of /16 to /24 and /32 to /48 changes
task automatic t_churn();
  int vrf;
  longint total;
  int count;
  int worst;
  real average;
  vrf = 30;
  begin_test("churn_cycles");
  void'($urandom(7));
  for (int item = 0; item < 1500; item++) begin
    bit family;
    family = ($urandom_range(3) == 0);
    add_route(vrf, family, random_len(family), cluster_prefix(family), nh($urandom_range(60000)));
  end
  $display("  loaded %0d routes", route_list.size());
  total = 0;
  count = 0;
  worst = 0;
  for (int item = 0; item < 600; item++) begin
    bit family;
    family = ($urandom_range(3) == 0);
    if ($urandom_range(1) == 0) begin
      int len;
      len = family ? $urandom_range(32, 48) : $urandom_range(16, 24);
      add_route(vrf, family, len, cluster_prefix(family), nh($urandom_range(60000)));
    end else begin
      route_key_t key;
      int tries;
      tries = 0;
      do begin
        key = route_list[$urandom_range(route_list.size()-1)];
        tries++;
      end while (tries < 50 && (key.family != family || (family ? (key.len < 32 || key.len > 48) :
                                                         (key.len < 16 || key.len > 24))));
      del_route(int'(key.vrf), key.family, int'(key.len), key.prefix);
    end
    total += last_cycles;
    count++;
    if (last_cycles > worst) worst = last_cycles;
    if (item % 100 == 99)
      $display("  %0d churn commands, %0.1f cycles each", count, real'(total) / count);
  end
  average = real'(total) / count;
  $display("  churn: %0d commands, %0.1f cycles per command, worst %0d", count, average, worst);
  check_vrf(vrf, 0, 200);
  check_vrf(vrf, 1, 200);
  drain_limbo();
  audit_all();
  end_test("churn_cycles");
  begin_test("churn_budget");
  if (average > 960.0) begin
    test_errors++;
    $display("  %0.1f cycles per command is over the 960-cycle budget", average);
  end
  end_test("churn_budget");
endtask

// Reset in the middle of a long rebuild, then use the block at once
task automatic t_reset_mid_command();
  cmd_t command;
  cpl_t cpl;
  int   vrf;
  vrf = 13;
  begin_test("reset_mid_command");
  for (int item = 0; item < 16; item++) begin
    add_route(vrf, 0, 24, v4(10, item * 9, item, 0), nh(item + 1));
  end
  command = '0;
  command.opcode = OP_ROUTE_ADD;
  command.tag = 16'h5a5a;
  command.vrf = VRF_W'(vrf);
  command.len = 8;
  command.target = nh(3);
  command.prefix = v4(10, 0, 0, 0);
  @(negedge clk);
  cmd_if.cmd_valid = 1'b1;
  cmd_if.cmd_data  = command;
  while (!cmd_if.cmd_ready) @(negedge clk);
  @(negedge clk);
  cmd_if.cmd_valid = 1'b0;
  repeat (60) @(negedge clk);
  rst = 1'b1;
  @(negedge clk);
  if (cmd_if.cmd_ready || cmd_if.cpl_valid) begin
    test_errors++;
    $display("  ready or completion during reset");
  end
  reset_dut();
  repeat (20) @(negedge clk);
  if (cmd_if.cpl_valid) begin
    test_errors++;
    $display("  completion of the command that reset discarded");
  end
  add_route(vrf, 0, 16, v4(10, 9, 0, 0), nh(5));
  add_route(vrf, 0, 0, '0, nh(6));
  add_route(vrf, 0, 24, v4(10, 9, 1, 0), nh(7));
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("reset_mid_command");
endtask

// Delete after an add has met pool-full on the shipped allocator
// Dense level-14 nodes of sixteen /120 routes each fill the level's run
// pool until an add is refused, and a delete that keeps its node dense must
// then still find a run block. Each node holds 17 runs, so a head of 16
// words and a tail of one, and the delete leaves it 16 runs in one head.
task automatic t_delete_reserve();
  int vrf;
  int nodes;
  int runs;
  int filled;
  bit full;
  addr_t prefix;
  route_key_t key;
  vrf = 13;
  begin_test("delete_reserve");
  full   = 1'b0;
  filled = 0;
  for (int node = 0; node < 256 && !full; node++) begin
    for (int entry = 0; entry < 16 && !full; entry++) begin
      prefix = {96'h2001_0db8_0000_0000_0000_0000, 16'(node), 8'(entry), 8'h00};
      drain_limbo();
      nodes = total_nodes();
      runs  = total_runs();
      raw_cmd(OP_ROUTE_ADD, vrf, 1, 120, prefix, nh(1 + entry % 2), 0);
      if (last_cpl.code == ERR_POOL_FULL) begin
        full   = 1'b1;
        filled = node;
        if (last_cpl.level != 14) begin
          test_errors++;
          $display("  pool full at level %0d, expected 14", last_cpl.level);
        end
        drain_limbo();
        if (total_nodes() != nodes || total_runs() != runs) begin
          test_errors++;
          $display("  occupancy changed by the refused add");
        end
      end else if (last_cpl.code != ERR_NONE) begin
        test_errors++;
        $display("  add %h/120: code %0d", prefix, last_cpl.code);
      end else begin
        key = key_of(vrf, 1, 120, prefix);
        if (!routes.exists(key)) route_list.push_back(key);
        routes[key] = nh(1 + entry % 2);
      end
    end
  end
  $display("  run pool of level 14 full after %0d dense nodes", filled);
  if (!full) begin
    test_errors++;
    $display("  no add was refused");
  end
  check_vrf(vrf, 1, -1);

  // Delete the last route of two dense nodes, which stay dense
  for (int node = 0; node < 2; node++) begin
    prefix = {96'h2001_0db8_0000_0000_0000_0000, 16'(node), 8'(15), 8'h00};
    del_route(vrf, 1, 120, prefix, 0);
  end
  check_vrf(vrf, 1, -1);
  drain_limbo();
  audit_all();
  end_test("delete_reserve");
endtask

// Run word of one entry of a node in the pool image
function automatic run_t entry_run(int level, node_t node, int entry);
  if (node_is_sparse(node)) begin
    int index;
    index = 0;
    for (int candidate = 1; candidate <= int'(sparse_last(node)); candidate++) begin
      if (int'(sparse_start(node, candidate)) <= entry) index = candidate;
    end
    return sparse_run(node, index);
  end else begin
    int count;
    count = 0;
    for (int bit_index = 0; bit_index <= entry; bit_index++) begin
      count += int'(dense_bitmap(node) [bit_index]);
    end
    return u_pool.get_run(level, longint'(dense_run_addr(node, STRIDE'(count - 1))));
  end
endfunction

// Node of a level on the path of an address
function automatic bit path_node(int vrf, bit family, addr_t addr, int level, output node_t node);
  node = '0;
  if (!root_valid(vrf, family)) return 1'b0;
  node = u_pool.get_node(0, longint'(root_of(vrf, family)));
  for (int step = 0; step < level; step++) begin
    run_t run;
    run = entry_run(step, node, int'(level_slice(addr, family, step)));
    if (!run.child) return 1'b0;
    node = u_pool.get_node(step + 1, longint'(run_as_child(run)));
  end
  return 1'b1;
endfunction

function automatic int node_runs(node_t node);
  int count;
  if (node_is_sparse(node)) return int'(sparse_last(node)) + 1;
  count = 0;
  for (int entry = 0; entry < FANOUT; entry++) count += int'(dense_bitmap(node) [entry]);
  return count;
endfunction

// Runs of a level-2 node holding /24 routes at entries 1 to added
function automatic int runs_for(int added);
  if (added == 0) return 1;
  if (added >= FANOUT - 1) return FANOUT;
  return added + 2;
endfunction

// Check that a command retired exactly the run blocks of the old node
function automatic void check_run_retires(int level, bit had_old, node_t old_node);
  blk_t expect_blks[$];
  if (had_old && !node_is_sparse(old_node)) begin
    int count;
    int tail_size;
    count = node_runs(old_node);
    expect_blks.push_back('{kind: BLK_RUN, level: LEVEL_W'(level),
                            order: ORDER_W'(log2_of(expect_head_size(count))),
                            addr: dense_head(old_node)});
    tail_size = expect_tail_size(count);
    if (tail_size != 0) begin
      expect_blks.push_back('{kind: BLK_RUN, level: LEVEL_W'(level),
                              order: ORDER_W'(log2_of(tail_size)), addr: dense_tail(old_node)});
    end
  end
  foreach (retired[item]) begin
    bit found;
    if (retired[item].kind != BLK_RUN) continue;
    found = 1'b0;
    foreach (expect_blks[want]) begin
      if (!found && retired[item] == expect_blks[want]) begin
        expect_blks.delete(want);
        found = 1'b1;
      end
    end
    if (!found) begin
      test_errors++;
      $display("  unexpected run block retired: level %0d addr %0d order %0d", retired[item].level,
               retired[item].addr, retired[item].order);
    end
  end
  foreach (expect_blks[want]) begin
    test_errors++;
    $display("  run block not retired: level %0d addr %0d order %0d", expect_blks[want].level,
             expect_blks[want].addr, expect_blks[want].order);
  end
endfunction

// Check the run count and blocks of the level-2 node at a checkpoint
task automatic check_grown(int vrf, int added);
  node_t node;
  int runs;
  if (!path_node(vrf, 0, v4(10, 7, 0, 0), 2, node)) begin
    test_errors++;
    $display("  no level-2 node with %0d added", added);
    return;
  end
  runs = node_runs(node);
  if (runs != runs_for(added) || node_is_sparse(node)) begin
    test_errors++;
    $display("  %0d routes: %0d runs, sparse %0d, expected %0d dense", added, runs,
             node_is_sparse(node), runs_for(added));
  end
  $display("  %0d runs: head %0d words at %0d, tail %0d words at %0d", runs,
           1 << dense_order(node), dense_head(node), expect_tail_size(runs), dense_tail(node));
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
endtask

// Grow one node through every tail size and shrink it back
task automatic t_grow_shrink();
  int vrf;
  int checkpoints[$];
  vrf = 40;
  begin_test("grow_shrink");
  checkpoints = '{9, 15, 16, 17, 18, 20, 24, 32, 33, 64, 65, 128, 129, 255, 256};

  // Add one /24 per step
  for (int added = 1; added < FANOUT; added++) begin
    node_t old_node;
    bit had_old;
    had_old = path_node(vrf, 0, v4(10, 7, 0, 0), 2, old_node);
    retired.delete();
    add_route(vrf, 0, 24, v4(10, 7, added, 0), nh(added));
    check_run_retires(2, had_old, old_node);
    if (runs_for(added) inside {checkpoints}) check_grown(vrf, added);
  end

  // Delete them from the top down
  for (int added = FANOUT - 1; added >= 1; added--) begin
    node_t old_node;
    bit had_old;
    had_old = path_node(vrf, 0, v4(10, 7, 0, 0), 2, old_node);
    retired.delete();
    del_route(vrf, 0, 24, v4(10, 7, added, 0), 0);
    check_run_retires(2, had_old, old_node);
    if (runs_for(added - 1) inside {checkpoints}) check_grown(vrf, added - 1);
  end

  if (root_valid(vrf, 0)) begin
    test_errors++;
    $display("  root still valid after the last delete");
  end
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("grow_shrink");
endtask

// Rewrite in place the runs of dense nodes with a one-word tail
task automatic t_cover_tail();
  int vrf;
  int chosen;
  node_t nodes[4];
  vrf = 41;
  begin_test("cover_tail");

  // Build four nodes of 17 runs
  for (int node = 0; node < 4; node++) begin
    for (int added = 1; added <= 15; added++) begin
      add_route(vrf, 0, 24, v4(10, 8 + node, added, 0), nh(16 * node + added));
    end
  end
  chosen = -1;
  for (int node = 0; node < 4; node++) begin
    if (!path_node(vrf, 0, v4(10, 8 + node, 0, 0), 2, nodes[node]) ||
        node_is_sparse(nodes[node]) || node_runs(nodes[node]) != 17) begin
      test_errors++;
      $display("  node %0d is not dense with 17 runs", node);
    end else if (dense_tail(nodes[node]) % RUN_BANKS != 0) begin
      chosen = node;
    end
  end
  if (chosen < 0) begin
    test_errors++;
    $display("  no one-word tail lies inside a row");
  end else begin
    $display("  node %0d has its tail at %0d", chosen, dense_tail(nodes[chosen]));
  end

  // Cover them with a /8 and take it away again
  for (int step = 0; step < 2; step++) begin
    if (step == 0) add_route(vrf, 0, 8, v4(10, 0, 0, 0), nh(500));
    else del_route(vrf, 0, 8, v4(10, 0, 0, 0), 0);
    check_vrf(vrf, 0, -1);
    for (int node = 0; node < 4 && chosen >= 0; node++) begin
      node_t now;
      run_t tail_run;
      void'(path_node(vrf, 0, v4(10, 8 + node, 0, 0), 2, now));
      if (now != nodes[node]) begin
        test_errors++;
        $display("  node %0d was replaced by a covering change", node);
      end
      tail_run = u_pool.get_run(2, longint'(dense_tail(now)));
      if (tail_run.child || int'(run_as_leaf(tail_run).len) != (step == 0 ? 8 : 0)) begin
        test_errors++;
        $display("  node %0d tail run holds length %0d after step %0d", node,
                 run_as_leaf(tail_run).len, step);
      end
    end
    drain_limbo();
    audit_all();
  end
  end_test("cover_tail");
endtask

`ifdef GR_TB_ALLOC_MODEL
// Pool full on the tail request after the head was granted
task automatic t_tail_pool_full();
  int vrf;
  int nodes;
  int runs;
  int grants;
  addr_t probes[$];
  lookup_res_t baseline[$];
  vrf = 42;
  begin_test("tail_pool_full");
  for (int added = 1; added <= 14; added++) begin
    add_route(vrf, 0, 24, v4(10, 7, added, 0), nh(added));
  end
  drain_limbo();
  for (int item = 0; item < 256; item++) probes.push_back(v4(10, 7, item, item));
  snapshot(vrf, 0, baseline, probes);
  nodes  = total_nodes();
  runs   = total_runs();
  grants = run_grants;

  // Leave room for the head of 16 words only
  u_alloc.run_limit[2] = u_alloc.run_used[2] + 16;
  raw_cmd(OP_ROUTE_ADD, vrf, 0, 24, v4(10, 7, 15, 0), nh(15), 0);
  if (last_cpl.code != ERR_POOL_FULL || last_cpl.level != 2) begin
    test_errors++;
    $display("  expected pool full at level 2, got code %0d level %0d", last_cpl.code,
             last_cpl.level);
  end
  if (run_grants - grants != 1) begin
    test_errors++;
    $display("  %0d run blocks granted before the failure, expected the head alone",
             run_grants - grants);
  end
  compare_snapshot(vrf, 0, baseline, probes);
  if (total_nodes() != nodes || total_runs() != runs) begin
    test_errors++;
    $display("  occupancy changed by a failed add: %0d nodes %0d runs, was %0d and %0d",
             total_nodes(), total_runs(), nodes, runs);
  end

  // The add goes through once the pool has room
  u_alloc.run_limit[2] = 1 << 30;
  add_route(vrf, 0, 24, v4(10, 7, 15, 0), nh(15));
  check_vrf(vrf, 0, -1);
  drain_limbo();
  audit_all();
  end_test("tail_pool_full");
endtask
`endif

task automatic run_tests();
  reset_dut();
  t_levels_v4();
  t_levels_v6();
  t_default();
  t_root_swap();
  t_collapse();
  t_no_change();
  t_push();
  t_dense_sparse();
  t_grow_shrink();
  t_cover_tail();
`ifdef GR_TB_ALLOC_MODEL
  t_tail_pool_full();
  t_pool_full();
  t_limbo_retry();
  t_cover_pool_full();
`endif
  t_cover_directed();
  t_cover_large();
`ifndef GR_TB_ALLOC_MODEL
  t_delete_reserve();
`endif
  t_reset_mid_command();
  for (int seed = 1; seed <= 3; seed++) t_random(seed);
  t_churn();
endtask
