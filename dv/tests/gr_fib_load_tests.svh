// Loaded-table tests

// Load the allocator state of a backdoor image
// The bound allocator checker only tracks the low addresses of each level,
// and its shadow must show the loaded blocks as owned, or the first delete
// that frees one of them is reported as a double free.
task automatic load_allocation(string path, output longint node_total, output longint word_total);
  int file;
  string line;
  int unsigned level, base, words, count;
  int unsigned node_count[gr_pkg::LEVELS];
  longint run_words[gr_pkg::LEVELS];
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned reserve;

  node_total = 0;
  word_total = 0;
  for (int index = 0; index < gr_pkg::LEVELS; index++) begin
    node_count[index] = 0;
    run_words[index]  = 0;
  end

  // Read node counts and run blocks
  file = $fopen(path, "r");
  if (file == 0) begin
    model.check(0, {"cannot open ", path});
    return;
  end
  while ($fgets(
      line, file
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if (line[0] == "C" && $sscanf(line, "C %d %d", level, count) == 2 && level < gr_pkg::LEVELS) begin
      node_count[level] = count;
      node_total += longint'(count);
    end else if (line[0] == "B" && $sscanf(line, "B %d %d %d", level, base, words) == 3) begin
`ifndef GR_STANDIN
      backdoor.take_run_block(level, base, words);
      for (int word = base; word < base + words && word < dut.u_alloc.u_alloc_chk.TRACK_WORDS; word++)
        dut.u_alloc.u_alloc_chk.word_owned[level][word] = 1'b1;
`endif
      if (level < gr_pkg::LEVELS) run_words[level] += longint'(words);
      word_total += longint'(words);
    end
  end
  $fclose(file);

  // Write the allocator registers and the checker shadow
`ifndef GR_STANDIN
  model.check(backdoor.load_allocator(node_count), "allocator state loaded by backdoor");
  for (int index = 1; index < gr_pkg::LEVELS; index++)
    for (int node = 0; node < node_count[index] && node < dut.u_alloc.u_alloc_chk.TRACK_NODES; node++)
      dut.u_alloc.u_alloc_chk.node_owned[index][node] = 1'b1;
  for (int index = 1; index < gr_pkg::LEVELS; index++) begin
    for (int node = 0; node < node_count[index] && node < gr_pkg::NODE_DEPTH[index]; node++)
      dut.u_alloc.u_alloc_chk.list_taken[index][node] = 1'b1;
    dut.u_alloc.u_alloc_chk.list_used[index] = node_count[index];
  end
`endif
  step($sformatf("allocator holds %0d nodes and %0d run words", node_total, word_total));

  // Read the use counts back, once the delete reserves have refilled
  repeat (200) @(negedge clk);
  reserve = 0;
  for (int order = 0; order <= gr_pkg::MAX_ORDER; order++)
    reserve += 1 << order;
  for (int index = 0; index < gr_pkg::LEVELS; index++) begin
    registers.read(REG_NODE_USED + 12'(8 * index), value, resp);
    model.check(resp == RESP_OKAY && value == node_count[index], $sformatf(
                "level %0d node use %0d after the load, expected %0d", index, value, node_count[index]));
    registers.read(REG_NODE_USED + 12'(8 * index + 4), value, resp);
    model.check(resp == RESP_OKAY && longint'(value) == run_words[index], $sformatf(
                "level %0d run use %0d after the load, expected %0d", index, value, run_words[index]));
    registers.read(12'h180 + 12'(4 * index), value, resp);
    model.check(resp == RESP_OKAY && 32'(value[31:16]) == reserve, $sformatf(
                "level %0d run reserve %0d words after the load, expected %0d", index, value[31:16],
                reserve));
  end
endtask

// Send keys on both lanes and wait for every result
task automatic sample_lookups(int unsigned count, int unsigned first_new);
  for (int i = 0; i < count / 2; i++) begin
    keys[0].queue.push_back(any_key());
    if (first_new < installed.size())
      keys[1].queue.push_back(key_near(installed[first_new+random.below(installed.size()-first_new)]));
    else keys[1].queue.push_back(any_key());
    if (keys[0].queue.size() > 4096) wait_keys();
  end
  wait_keys();
endtask

// Command time over a churn on the largest table the pools hold
task automatic test_perf_loaded();
  string routes_path, image_path, groups_path, alloc_path, churn_path;
  int unsigned sample_count;
  int unsigned churn_count;
  int unsigned first_new;
  int churn_file;
  longint node_total, word_total;
  longint churn_start, finish;
  longint average;

  if (!$value$plusargs("routes=%s", routes_path) || !$value$plusargs("image=%s", image_path) ||
      !$value$plusargs("alloc=%s", alloc_path) || !$value$plusargs("churn_file=%s", churn_path)) begin
    model.check(0, "perf_loaded needs +routes, +image, +alloc and +churn_file");
    return;
  end
  if (!$value$plusargs("groups=%s", groups_path)) groups_path = "";
  if (!$value$plusargs("sample=%d", sample_count)) sample_count = 20000;

  // Load the table by backdoor
  step("loading the table image by backdoor");
  load_image(routes_path, image_path, groups_path);
  load_allocation(alloc_path, node_total, word_total);
  $display("measured loaded table: %0d routes, %0d nodes, %0d run words (make perf)",
           installed.size(), node_total, word_total);

  // Check a sample of lookups before the churn
  step($sformatf("%0d sample lookups on the loaded table", sample_count));
  sample_lookups(sample_count, installed.size());

  // Run the churn with both lanes at two keys per clock
  step("churn with both lanes at two keys per clock");
  results[0].set_backpressure(100, 0, 0);
  results[1].set_backpressure(100, 0, 0);
  keys[0].set_rate(100, 0, 0);
  keys[1].set_rate(100, 0, 0);
  first_new = installed.size();
  feeder_depth = 16;
  start_feeder();
  repeat (64) @(negedge clk);
  key_bubbles[0] = 0;
  key_bubbles[1] = 0;
  count_bubbles = 1;
  churn_start = cycle;
  churn_count = 0;
  churn_file = $fopen(churn_path, "r");
  if (churn_file == 0) model.check(0, {"cannot open ", churn_path});
  while (churn_file != 0 && churn_command(
      churn_file
  )) begin
    churn_count++;
    if (churn_count % 250 == 0) step($sformatf("%0d churn commands queued", churn_count));
    throttle_commands(64, 32);
  end
  if (churn_file != 0) $fclose(churn_file);
  wait_commands(20000000);
  finish = cycle;
  count_bubbles = 0;
  stop_feeder();
  wait_keys(2000000);

  // Report the command time and the key port bubbles
  average = churn_count != 0 ? (finish - churn_start) / longint'(churn_count) : 0;
  $display(
      "measured route command time over %0d churn commands on a loaded table of %0d routes: %0d cycles each, target 960 (make perf)",
      churn_count, first_new, average);
  model.check(churn_count != 0 && average <= 960, "average route command time within 960 cycles on the loaded table");
  $display(
      "measured key port bubbles over %0d churn cycles at two keys per clock: lane 0 %0d, lane 1 %0d, target 0 (make perf)",
      finish - churn_start, key_bubbles[0], key_bubbles[1]);
  model.check(key_bubbles[0] == 0 && key_bubbles[1] == 0, "no bubble at two keys per clock on the loaded table");

  // Check lookups again, half of them near the churned routes
  step($sformatf("%0d sample lookups after the churn", sample_count));
  sample_lookups(sample_count, first_new);
endtask

// Loaded-table test
`GR_TEST("perf_loaded", test_perf_loaded())
