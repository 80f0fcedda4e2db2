// Grenoble-FIB top-level testbench


module gr_fib_tb;

  import gr_fib_tb_pkg::*;
  import gr_fib_model_pkg::*;
  import gr_fib_bfm_pkg::*;

  import "DPI-C" function void exit(input int status);

  // Build under test
`ifdef GR_TB_ACL
  localparam bit TB_ACL_EN = 1'b1;
`else
  localparam bit TB_ACL_EN = 1'b0;
`endif

  // Clock, reset and cycle count
  logic   clk = 0;
  logic   rst = 1;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  gr_fib_stream_if #(KEY_BITS) key_if[2] (
      .clk(clk),
      .rst(rst)
  );
  gr_fib_stream_if #(RESULT_BITS) result_if[2] (
      .clk(clk),
      .rst(rst)
  );
  gr_fib_stream_if #(BEAT_BITS) command_if (
      .clk(clk),
      .rst(rst)
  );
  gr_fib_stream_if #(BEAT_BITS) completion_if (
      .clk(clk),
      .rst(rst)
  );
  gr_fib_axil_if axil_if (
      .clk(clk),
      .rst(rst)
  );
  logic irq;

  gr_fib #(
      .ACL_EN(TB_ACL_EN)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .key0_tvalid   (key_if[0].tvalid),
      .key0_tready   (key_if[0].tready),
      .key0_tdata    (key_if[0].tdata),
      .key1_tvalid   (key_if[1].tvalid),
      .key1_tready   (key_if[1].tready),
      .key1_tdata    (key_if[1].tdata),
      .res0_tvalid   (result_if[0].tvalid),
      .res0_tready   (result_if[0].tready),
      .res0_tdata    (result_if[0].tdata),
      .res1_tvalid   (result_if[1].tvalid),
      .res1_tready   (result_if[1].tready),
      .res1_tdata    (result_if[1].tdata),
      .cmd_tvalid    (command_if.tvalid),
      .cmd_tready    (command_if.tready),
      .cmd_tdata     (command_if.tdata),
      .cmd_tlast     (command_if.tlast),
      .cpl_tvalid    (completion_if.tvalid),
      .cpl_tready    (completion_if.tready),
      .cpl_tdata     (completion_if.tdata),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (axil_if.wstrb),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .irq           (irq)
  );

`ifndef GR_STANDIN
  gr_backdoor backdoor ();
`endif

  assign result_if[0].tlast  = 1'b1;
  assign result_if[1].tlast  = 1'b1;
  assign completion_if.tlast = 1'b1;

  // Models
  gr_fib_model model;
  gr_fib_model plan;
  key_source keys[2];
  stream_sink results[2];
  command_source commands;
  stream_sink completions;
  axil_master registers;

  string test_name;
  int unsigned seed;
  random_source random;
  longint watchdog_limit;
  longint idle_cycles;
  bit monitor_enable;

  // Latency measured with an empty result queue, per lane and family
  int unsigned latency_min[2][2];
  int unsigned latency_max[2][2];
  longint latency_count[2][2];
  longint accept_cycle[2][$];
  logic accept_family[2][$];
  longint present_cycle[2];
  longint last_fire[2];

  // Key port bubbles while keys wait
  longint key_bubbles[2];
  bit count_bubbles;

  // Register write capture
  logic [11:0] write_address;
  logic [31:0] write_data;
  logic [3:0] write_strobe;
  bit write_address_taken;
  bit write_data_taken;

  // Port monitors feed the model in port order
  always @(posedge clk) begin
    if (rst) begin
      write_address_taken = 0;
      write_data_taken = 0;
    end
    if (!rst && monitor_enable) begin
      // Tell the model about a hash register write before the keys of this cycle
      if (axil_if.awvalid && axil_if.awready) begin
        write_address = axil_if.awaddr;
        write_address_taken = 1;
      end
      if (axil_if.wvalid && axil_if.wready) begin
        write_data   = axil_if.wdata;
        write_strobe = axil_if.wstrb;
        write_data_taken = 1;
      end
      if (write_address_taken && write_data_taken &&
          ((axil_if.awvalid && axil_if.awready) || (axil_if.wvalid && axil_if.wready)))
        model.hash_write_taken(write_address, write_data, write_strobe);
      if (axil_if.bvalid && axil_if.bready) begin
        write_address_taken = 0;
        write_data_taken = 0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane == 0 ? (key_if[0].tvalid && key_if[0].tready) :
                        (key_if[1].tvalid && key_if[1].tready)) begin
          key_data_t key;
          key = lane == 0 ? key_if[0].tdata : key_if[1].tdata;
          model.key_accepted(lane, key, cycle);
          accept_cycle[lane].push_back(cycle);
          accept_family[lane].push_back(key[266]);
        end
        if (count_bubbles && (lane == 0 ? (key_if[0].tvalid && !key_if[0].tready) :
                                          (key_if[1].tvalid && !key_if[1].tready)))
          key_bubbles[lane]++;
      end
      if (result_if[0].tvalid) note_present(0);
      if (result_if[1].tvalid) note_present(1);
      if (result_if[0].tvalid && result_if[0].tready) begin
        note_result(0);
        model.result_seen(0, result_if[0].tdata, cycle);
      end
      if (result_if[1].tvalid && result_if[1].tready) begin
        note_result(1);
        model.result_seen(1, result_if[1].tdata, cycle);
      end
      if (command_if.tvalid && command_if.tready)
        void'(model.command_beat(command_if.tdata, command_if.tlast, cycle));
      if (completion_if.tvalid && completion_if.tready) begin
        model.completion_seen(completion_if.tdata, cycle);
      end
      if (axil_if.bvalid && axil_if.bready && axil_if.bresp == RESP_OKAY)
        model.register_write(write_address, write_data, write_strobe);
    end
  end

  function automatic void note_present(int lane);
    if (present_cycle[lane] < 0) present_cycle[lane] = cycle;
  endfunction

  function automatic void note_result(int lane);
    longint accepted;
    logic   family;
    if (accept_cycle[lane].size() == 0) return;
    accepted = accept_cycle[lane].pop_front();
    family   = accept_family[lane].pop_front();
    if (last_fire[lane] < accepted + longint'(LOOKUP_LATENCY) && present_cycle[lane] >= 0) begin
      int unsigned latency;
      latency = int'(present_cycle[lane] - accepted);
      if (latency_count[lane][family] == 0 || latency < latency_min[lane][family])
        latency_min[lane][family] = latency;
      if (latency_count[lane][family] == 0 || latency > latency_max[lane][family])
        latency_max[lane][family] = latency;
      latency_count[lane][family]++;
    end
    last_fire[lane] = cycle;
    present_cycle[lane] = -1;
  endfunction

  // Watchdog on port activity
  always @(posedge clk) begin
    if (key_if[0].fire || key_if[1].fire || result_if[0].fire || result_if[1].fire ||
        command_if.fire || completion_if.fire || axil_if.b_fire || axil_if.r_fire || rst)
      idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (watchdog_limit != 0 && idle_cycles > watchdog_limit) begin
      $display("[%0t] FAIL watchdog: no port activity for %0d cycles", $time, idle_cycles);
      model.check(0, "watchdog");
      finish_run();
    end
  end

  // Raise reset and drop what the drivers hold
  task automatic raise_reset();
    rst = 1;
    monitor_enable = 0;
    keys[0].flush();
    keys[1].flush();
    commands.flush();
  endtask

  // Forget the key port records of both lanes
  task automatic clear_lanes();
    for (int lane = 0; lane < 2; lane++) begin
      accept_cycle[lane].delete();
      accept_family[lane].delete();
      present_cycle[lane] = -1;
      last_fire[lane] = -1000;
    end
  endtask

  // Reset the model and release reset
  task automatic release_reset();
    model.reset();
    plan.reset();
    clear_lanes();
    monitor_enable = 1;
    rst = 0;
  endtask

  // Reset the block and the model together
  task automatic apply_reset(int unsigned length);
    @(negedge clk);
    raise_reset();
    repeat (length) @(negedge clk);
    release_reset();
  endtask

  // Ports closed through the reset tree
  // Every ready and valid must be low while rst is high and in the first
  // RESET_STAGES cycles after it falls. The first rising edge of the run is
  // not checked, because the design starts from random register values.
  int unsigned reset_since_fall = 0;
  bit reset_sampled = 0;
  longint reset_closed_checks = 0;

  // Initialization time
  // The units leave reset in cycle RESET_STAGES. cmd_tready is first high
  // 4,097 cycles later and the key readies one cycle after it, in cycles
  // 4,101 and 4,102 with the shipped tree. The route-ACL build opens one
  // cycle later, because the rule engine waits for the last write of its
  // directory sweep to land.
`ifdef GR_TB_ACL
  localparam longint INIT_OPEN[3] = '{4099, 4099, 4098};
`else
  localparam longint INIT_OPEN[3] = '{4098, 4098, 4097};
`endif
  longint cycles_since_fall = 0;
  longint first_open[3] = '{-1, -1, -1};

  always @(posedge clk) begin
    if (reset_sampled && (rst || reset_since_fall < gr_pkg::RESET_STAGES)) begin
      logic [10:0] open;
      open = {
        key_if[0].tready,
        key_if[1].tready,
        command_if.tready,
        result_if[0].tvalid,
        result_if[1].tvalid,
        completion_if.tvalid,
        axil_if.awready,
        axil_if.wready,
        axil_if.arready,
        axil_if.bvalid,
        axil_if.rvalid
      };
      reset_closed_checks <= reset_closed_checks + 1;
      if (open !== '0)
        model.check(0, $sformatf(
                    "%s: ready or valid high (key0 key1 cmd res0 res1 cpl aw w ar b r = %011b)",
                    rst ? "rst high" : $sformatf("cycle %0d after rst fell", reset_since_fall),
                    open));
    end
    if (rst) begin
      reset_sampled <= 1;
      reset_since_fall <= 0;
    end else if (reset_since_fall <= gr_pkg::RESET_STAGES) reset_since_fall <= reset_since_fall + 1;
  end

  always @(posedge clk) begin
    logic [2:0] ready;
    ready = {command_if.tready, key_if[1].tready, key_if[0].tready};
    if (rst) begin
      cycles_since_fall <= 0;
      first_open <= '{-1, -1, -1};
    end else begin
      cycles_since_fall <= cycles_since_fall + 1;
      for (int p = 0; p < 3; p++)
        if (ready[p] === 1'b1 && first_open[p] < 0) first_open[p] <= cycles_since_fall;
    end
  end

  // Poll STATUS until initialization is done
  task automatic wait_ready();
    logic [31:0] value;
    logic [1:0] resp;
    longint start;
    start = cycle;
    do begin
      registers.read(REG_STATUS, value, resp);
      if (cycle - start > 100000) begin
        model.check(0, "initialization did not finish within 100000 cycles");
        finish_run();
      end
    end while (!value[0]);
    $display("[%0t] initialization done after %0d cycles", $time, cycle - start);
  endtask

  // Print the closing line and end the run
  function automatic void finish_run();
    int unsigned failed;
    int unsigned passed;
    failed = model.failed + dut.chk.failures;
    passed = model.passed + dut.chk.passes;
    if (passed == 0 && failed == 0) failed = 1;
    $display("%0d passed, %0d failed", passed, failed);
    $fflush();
    // End through $finish without exit(), which would skip the coverage write
    if (failed == 0 && $test$plusargs("finish")) $finish;
    else exit(failed == 0 ? 0 : 1);
  endfunction

  // Test dispatch
  // Every test runs from its own initial block, because the model compiler
  // inlines each test task into the block that calls it. One block per test
  // keeps every coroutine small enough to compile and lets the C++ files
  // build in parallel.
  bit test_start = 1'b0;
  bit test_done = 1'b0;
  int unsigned test_claims = 0;

`define GR_TEST(NAME, CALL) \
  initial begin \
    wait (test_start); \
    if (test_name == NAME) begin \
      test_claims++; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  // Include the tests of this testbench variant only
  `include "gr_fib_tests.svh"
`ifdef GR_TB_ACL
  `include "gr_fib_acl_rule_tests.svh"
  `include "gr_fib_acl_commit_tests.svh"
  `include "gr_fib_acl_field_tests.svh"
  `include "gr_fib_aclcov_tests.svh"
  `include "gr_fib_acl_stash_tests.svh"
  `include "gr_fib_race_tests.svh"
`ifdef GR_ASAP7_MACROS
`ifdef GR_TREE_POOLS
  `include "gr_fib_tile_tests.svh"
`endif
`endif
`elsif GR_SMALL_POOLS
  `include "gr_fib_pool_tests.svh"
`else
  `include "gr_fib_load_tests.svh"
  `include "gr_fib_cover_tests.svh"
  `include "gr_fib_block_tests.svh"
  `include "gr_fib_race_tests.svh"
  `include "gr_fib_port_tests.svh"
  `include "gr_fib_churn_tests.svh"
`endif

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 200000;
    $display("[%0t] test %s seed %0d, %s build", $time, test_name, seed,
             TB_ACL_EN ? "route-ACL" : "route");

    model = new();
    plan = new();
    model.acl_en = TB_ACL_EN;
    plan.acl_en = TB_ACL_EN;
    plan.error_print_limit = 0;
    model.trace = $test$plusargs("trace");
    if (!$value$plusargs("print_limit=%d", model.error_print_limit)) model.error_print_limit = 40;
`ifdef GR_ASAP7_MACROS
`ifdef GR_TREE_POOLS
    report_clusters();
`endif
`endif
    random = new(seed);
    keys[0] = new(key_if[0], seed * 8 + 1);
    keys[1] = new(key_if[1], seed * 8 + 2);
    results[0] = new(result_if[0], seed * 8 + 3);
    results[1] = new(result_if[1], seed * 8 + 4);
    commands = new(command_if, seed * 8 + 5);
    completions = new(completion_if, seed * 8 + 6);
    registers = new(axil_if, seed * 8 + 7);
    registers.idle();
    for (int lane = 0; lane < 2; lane++) begin
      present_cycle[lane] = -1;
      last_fire[lane] = -1000;
      key_bubbles[lane] = 0;
      for (int family = 0; family < 2; family++) latency_count[lane][family] = 0;
    end

    fork
      keys[0].run();
      keys[1].run();
      results[0].run();
      results[1].run();
      commands.run();
      completions.run();
    join_none

    apply_reset(8);
    wait_ready();
    // Start the test that +test names
    test_start = 1'b1;
    #1;
    if (test_claims == 0) model.check(0, {"unknown test ", test_name});
    else wait (test_done);

    drain(200000);
    report_latency();
    check_latency();
    model.report_cover();
    finish_run();
  end

endmodule
