// Tile-model tests

// Cluster levels of the tile trees
// Every tree of this geometry fits in one cluster. A smaller cluster size
// would give the next-hop and ECMP bucket lane reads a cluster register,
// which the resolve stage has no cycle for, so the counts are only printed.
function automatic void report_clusters();
  int unsigned lane_trees;
  int unsigned control_trees;
  lane_trees = 0;
  control_trees = 0;
  $display("tiles: %0d tiles per group, %0d groups per cluster", gr_ram_pkg::RAM_GROUP_TILES,
           gr_ram_pkg::RAM_CLUSTER_GROUPS);

  // Report each level from the package functions
  for (int unsigned level = 0; level < gr_pkg::LEVELS; level++) begin
    int unsigned width;
    int unsigned depth;
    int unsigned node_lane;
    int unsigned node_control;
    int unsigned run_lane;
    int unsigned run_control;
    int unsigned run_depth;
    width = (level == 0) ? gr_pkg::ROOT_ENTRY_W : gr_pkg::NODE_W;
    depth = (level == 0) ? gr_pkg::ROOTS : gr_pkg::NODE_DEPTH[level];
    run_depth = gr_pkg::RUN_DEPTH[level] / gr_pkg::RUN_BANKS;
    node_lane = gr_ram_pkg::ram_1r1w_clusters(width, depth);
    node_control = gr_ram_pkg::ram_clusters(gr_ram_pkg::ram_sp_cols(width, depth),
                                            gr_ram_pkg::ram_sp_rows(width, depth));
    run_lane = gr_ram_pkg::ram_pack_clusters(gr_pkg::RUN_W, run_depth, 2);
    run_control = gr_ram_pkg::ram_clusters(gr_ram_pkg::ram_sp_cols(gr_pkg::RUN_W, run_depth),
                                           gr_ram_pkg::ram_sp_rows(gr_pkg::RUN_W, run_depth));
    $display("tiles: level %0d nodes, %0d lane and %0d control clusters, %0d read copies, latency write %0d read %0d",
             level, node_lane, node_control, gr_pkg::node_read_copies(level),
             gr_pkg::NODE_WR_LAT[level], gr_pkg::NODE_RD_LAT[level]);
    $display("tiles: level %0d runs, %0d lane and %0d control clusters, %0d read copies, latency write %0d read %0d",
             level, run_lane, run_control, gr_pkg::run_read_copies(level),
             gr_pkg::RUN_WR_LAT[level], gr_pkg::RUN_RD_LAT[level]);
    if (node_lane > 1) lane_trees++;
    if (run_lane > 1) lane_trees++;
    if (node_control > 1) control_trees++;
    if (run_control > 1) control_trees++;
  end

  // Print the totals
  $display("tiles: lookup latency %0d cycles, %0d lane and %0d control tables with clusters",
           gr_pkg::LATENCY, lane_trees, control_trees);
endfunction

// Level-1 nodes in the second group of their control copy
// The backdoor cannot write the tiles, so the table is loaded by command
// after the level-1 node mark is moved to the first node of the second
// group. The nodes below the mark stay taken and unread, as in a table that
// already holds that many level-1 nodes.
task automatic test_node_group();
  int unsigned mark;
  int unsigned count;
  int unsigned vrf_count;
  longint reads_before;
  longint writes_before;
  longint tile_reads_before;
  longint tile_writes_before;
  logic [31:0] value;
  logic [1:0] resp;
  if (!$value$plusargs("commands=%d", count)) count = 120;
  vrf_count = 4;

  // Move the level-1 node mark and the allocator checker shadow with it
  mark = dut.u_tile_chk.NODE_GROUP_WORDS;
  step($sformatf("level-1 node mark moved to node %0d", mark));
  model.check(backdoor.set_node_mark(1, mark), "level-1 node mark set by backdoor");
  for (int node = 0; node < int'(mark); node++) begin
    dut.u_alloc.u_alloc_chk.list_taken[1][node] = 1'b1;
    if (node < int'(dut.u_alloc.u_alloc_chk.TRACK_NODES))
      dut.u_alloc.u_alloc_chk.node_owned[1][node] = 1'b1;
  end
  dut.u_alloc.u_alloc_chk.list_used[1] = mark;
  repeat (200) @(negedge clk);
  registers.read(REG_NODE_USED + 12'd8, value, resp);
  model.check(resp == RESP_OKAY && value == mark, $sformatf(
              "level-1 node use %0d after the mark moved, expected %0d", value, mark));

  // Load routes under a few level-1 nodes per VRF and family
  step("loading routes under the second group");
  for (int hop = 0; hop < 64; hop++) void'(write_hop(16'(hop), {random.next(), random.next()}));
  void'(barrier());
  for (int i = 0; i < 64; i++) begin
    logic [9:0] vrf;
    logic family;
    int unsigned length;
    logic [127:0] base;
    vrf = 10'(random.below(vrf_count));
    family = random.percent(40);
    base = family ? {8'h20, 120'd0} : ipv4(10 + random.below(2), 0, 0, 0);
    length = family ? 9 + random.below(56) : 9 + random.below(24);
    void'(add_route(
        vrf, family, length, address_in(family, base, 8), hop_target(random.below(64))
    ));
    throttle_commands(64, 32);
  end
  wait_commands();
  step($sformatf("%0d routes loaded", installed.size()));

  // Probe every route on both lanes before the churn
  step("lookups before the churn");
  foreach (installed[i]) begin
    keys[i%2].queue.push_back(key_near(installed[i]));
    keys[(i+1)%2].queue.push_back(key_near(installed[i]));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();

  // Churn under the same level-1 nodes with both lanes running
  reads_before = dut.u_tile_chk.node_upper_reads;
  writes_before = dut.u_tile_chk.node_upper_writes;
  tile_reads_before = dut.u_tile_chk.node_tile_reads;
  tile_writes_before = dut.u_tile_chk.node_tile_writes;
  step($sformatf("%0d route commands with both lanes running", count));
  results[0].set_backpressure(90, 2, 100);
  results[1].set_backpressure(80, 0, 0);
  feeder_focus = installed;
  start_feeder();
  for (int i = 0; i < count; i++) begin
    if (random.percent(50) && installed.size() > 16) begin
      route_t route;
      route = installed[random.below(installed.size())];
      void'(delete_route(route.vrf, route.family, route.length, route.prefix));
    end else begin
      logic [9:0] vrf;
      logic family;
      int unsigned length;
      logic [127:0] base;
      vrf = 10'(random.below(vrf_count));
      family = random.percent(40);
      base = family ? {8'h20, 120'd0} : ipv4(10 + random.below(2), 0, 0, 0);
      length = family ? 9 + random.below(56) : 9 + random.below(24);
      void'(add_route(
          vrf, family, length, address_in(family, base, 8), hop_target(random.below(64))
      ));
    end
    throttle_commands(16, 8);
    if (i % 40 == 39) begin
      feeder_focus = installed;
      step($sformatf("%0d route commands queued", i + 1));
    end
  end
  wait_commands();
  stop_feeder();
  wait_keys();
  model.check(
      dut.u_tile_chk.node_upper_reads > reads_before &&
          dut.u_tile_chk.node_upper_writes > writes_before,
      $sformatf(
      "churn read %0d and wrote %0d level-1 nodes in the second group",
      dut.u_tile_chk.node_upper_reads - reads_before,
      dut.u_tile_chk.node_upper_writes - writes_before
      ));
  model.check(
      dut.u_tile_chk.node_tile_reads > tile_reads_before &&
          dut.u_tile_chk.node_tile_writes > tile_writes_before,
      $sformatf(
      "churn enabled a second-group tile for %0d reads and %0d writes",
      dut.u_tile_chk.node_tile_reads - tile_reads_before,
      dut.u_tile_chk.node_tile_writes - tile_writes_before
      ));

  // Probe every route on both lanes after the churn
  step("lookups after the churn");
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  foreach (installed[i]) begin
    keys[i%2].queue.push_back(key_near(installed[i]));
    keys[(i+1)%2].queue.push_back(key_near(installed[i]));
    if (keys[0].queue.size() > 256) wait_keys();
  end
  wait_keys();
  model.check(dut.u_tile_chk.node_upper_reached(),
              "rebuilder read and wrote the second group of the level-1 node control copy");
endtask

`GR_TEST("node_group", test_node_group())
