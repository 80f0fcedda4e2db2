// End-to-end lookup through tables loaded by the backdoor

module tb_gr_fib_lookup;
  import gr_pkg::*;
  import gr_ram_pkg::*;

  bit running = 1'b1;

  localparam int unsigned SEED = 32'h3c51_0a7d;
  localparam int unsigned INIT_LIMIT = 20_000;
  localparam int unsigned KEYS_PER_LANE = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 60_000;
  localparam int unsigned PLAN_LATENCY = 86;

  // VRFs of the test table
  localparam logic [VRF_W-1:0] VRF_DEFAULT = VRF_W'(1);
  localparam logic [VRF_W-1:0] VRF_SPARSE = VRF_W'(2);
  localparam logic [VRF_W-1:0] VRF_DENSE = VRF_W'(3);
  localparam logic [VRF_W-1:0] VRF_EMPTY = VRF_W'(4);
  localparam int unsigned DENSE_BASE = 40;
  localparam int unsigned CHILD_NODE = 7;

  // Next hops of the test table
  localparam int unsigned NH_DEFAULT = 11;
  localparam int unsigned NH_SPARSE = 12;
  localparam int unsigned NH_DEEP = 13;
  localparam int unsigned NH_UPPER = 14;

  typedef struct {
    result_t     result;
    int unsigned cycle;
  } expect_t;

  typedef struct {
    logic [EPOCH_W-1:0] epoch;
    int unsigned        cycle;
  } admit_t;

  // Admission to the next-hop tile's sample of the read
  localparam int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS);
  localparam int unsigned NH_RD_LAT = ram_1r1w_rd_lat(NH_DATA_W, NEXT_HOPS, 1);
  localparam int unsigned RELEASE_DELAY =
      WALK_CYCLES + 2 + ((NH_RD_LAT < NH_WR_LAT) ? NH_RD_LAT : NH_WR_LAT) - 1;

  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [LANES-1:0] key_tvalid = '0;
  key_t [LANES-1:0] key_tdata = '0;
  int unsigned cycle = 0;
  /* verilator lint_on PROCASSINIT */
  logic [LANES-1:0] key_tready;
  logic [LANES-1:0] res_valid;
  logic [LANES-1:0][RESULT_W-1:0] res_data;
  logic cmd_tready;
  logic cpl_tvalid;
  logic [CPL_W-1:0] cpl_tdata;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  gr_fib dut (
      .clk           (clk),
      .rst           (rst),
      .key0_tvalid   (key_tvalid[0]),
      .key0_tready   (key_tready[0]),
      .key0_tdata    (key_tdata[0]),
      .key1_tvalid   (key_tvalid[1]),
      .key1_tready   (key_tready[1]),
      .key1_tdata    (key_tdata[1]),
      .res0_tvalid   (res_valid[0]),
      .res0_tready   (1'b1),
      .res0_tdata    (res_data[0]),
      .res1_tvalid   (res_valid[1]),
      .res1_tready   (1'b1),
      .res1_tdata    (res_data[1]),
      .cmd_tvalid    (1'b0),
      .cmd_tready    (cmd_tready),
      .cmd_tdata     ('0),
      .cmd_tlast     (1'b0),
      .cpl_tvalid    (cpl_tvalid),
      .cpl_tready    (1'b1),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  gr_backdoor u_backdoor ();

  int unsigned passed = 0;
  int unsigned failed = 0;
  expect_t expected[LANES][$];
  admit_t admitted[LANES][$];
  int unsigned sent_count[LANES];
  int unsigned taken_count[LANES];
  logic [NH_DATA_W-1:0] nh_data[NEXT_HOPS];
  bit offering = 1'b0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Clock, stopped at the end so that the run finishes on the verdict line
  initial begin
    while (running) #1 clk = ~clk;
  end

  // Node word builders
  function automatic node_t sparse_node(input run_t run);
    node_t node;
    node = '0;
    node[NODE_FMT_BIT] = NODE_SPARSE;
    node[SPARSE_RUN_LSB+:RUN_W] = run;
    return node;
  endfunction

  function automatic root_ext_t root_ext(input logic node_valid, input logic dflt_valid,
                                         input int unsigned nh);
    return
    '{
        node_valid: node_valid,
        dflt_valid: dflt_valid,
        dflt_target: '{ecmp: 1'b0, index: NH_W'(nh)}
    }
    ;
  endfunction

  function automatic target_t next_hop(input int unsigned nh);
    return '{ecmp: 1'b0, index: NH_W'(nh)};
  endfunction

  // Load the test table through the backdoor
  task automatic load_tables();
    logic [FANOUT-1:0] bitmap;
    foreach (nh_data[index]) begin
      nh_data[index] = {$urandom, $urandom};
    end
    for (int unsigned nh = NH_DEFAULT; nh <= NH_UPPER; nh++) begin
      u_backdoor.write_next_hop(nh, nh_data[nh]);
    end

    for (int family = 0; family < 2; family++) begin
      // Default route only
      u_backdoor.write_root(1'(family), VRF_DEFAULT, '0, root_ext(1'b0, 1'b1, NH_DEFAULT));

      // One /8 leaf in a sparse root node
      u_backdoor.write_root(1'(family), VRF_SPARSE, sparse_node(
                            run_leaf(LEN_W'(8), next_hop(NH_SPARSE))), root_ext(1'b1, 1'b0, 0));

      // Dense root: lower half to a child node, upper half a /1 leaf
      // Its two runs are held in a one-word head block and a one-word tail block.
      bitmap = '0;
      bitmap[0] = 1'b1;
      bitmap[FANOUT/2] = 1'b1;
      u_backdoor.write_root(1'(family), VRF_DENSE, dense_word(bitmap, RUN_AW'(DENSE_BASE), ORDER_W'(0),
                            RUN_AW'(DENSE_BASE + 1)),
                            root_ext(1'b1, 1'b0, 0));
    end
    u_backdoor.write_run(0, DENSE_BASE, run_child(NODE_AW'(CHILD_NODE)));
    u_backdoor.write_run(0, DENSE_BASE + 1, run_leaf(LEN_W'(1), next_hop(NH_UPPER)));
    u_backdoor.write_node(1, CHILD_NODE, sparse_node(run_leaf(LEN_W'(16), next_hop(NH_DEEP))));
  endtask

  // Reference result of the test table
  function automatic result_t model_result(input key_t key);
    result_t result;
    logic upper;
    result = '0;
    result.tclass = key.prio;
    upper = (key.family == FAMILY_V6) ? key.dst[ADDR_W-1] : key.dst[V4_ADDR_W-1];
    case (key.vrf)
      VRF_DEFAULT: begin
        result.status = STATUS_HIT;
        result.is_default = 1'b1;
        result.nh_index = NH_W'(NH_DEFAULT);
      end
      VRF_SPARSE: begin
        result.status = STATUS_HIT;
        result.len = LEN_W'(8);
        result.nh_index = NH_W'(NH_SPARSE);
      end
      VRF_DENSE: begin
        result.status = STATUS_HIT;
        result.len = upper ? LEN_W'(1) : LEN_W'(16);
        result.nh_index = upper ? NH_W'(NH_UPPER) : NH_W'(NH_DEEP);
      end
      VRF_EMPTY: result.status = STATUS_MISS;
      default:   result.status = STATUS_MISS;
    endcase
    if (result.status == STATUS_HIT) begin
      result.nh_data = nh_data[result.nh_index];
    end
    return result;
  endfunction

  function automatic key_t random_key();
    logic [KEY_W-1:0] bits;
    key_t key;
    for (int word = 0; word < (KEY_W + 31) / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    key = key_t'(bits);
    key.vrf = VRF_W'($urandom_range(4, 1));
    return key;
  endfunction

  // Keys at full rate, results checked for value and exact latency
  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      for (int lane = 0; lane < LANES; lane++) begin
        // Each admitted lookup releases its epoch at the next-hop read
        if (!rst && dut.epoch_if.admit[lane]) begin
          admitted[lane].push_back('{epoch: dut.epoch_if.epoch, cycle: cycle});
        end
        if (!rst && dut.epoch_if.release_valid[lane]) begin
          if (admitted[lane].size() == 0) begin
            check(1'b0, $sformatf("lane %0d release without admission", lane));
          end else begin
            admit_t admit;
            admit = admitted[lane].pop_front();
            check(dut.epoch_if.release_epoch[lane] == admit.epoch, $sformatf(
                  "lane %0d released epoch", lane));
            check(cycle == admit.cycle + RELEASE_DELAY, $sformatf(
                  "lane %0d release after %0d cycles", lane, cycle - admit.cycle));
          end
        end

        if (!rst && key_tvalid[lane] && key_tready[lane]) begin
          expected[lane].push_back('{result: model_result(key_tdata[lane]), cycle: cycle});
          sent_count[lane]++;
          key_tvalid[lane] <= 1'b0;
        end
        if (offering && sent_count[lane] < KEYS_PER_LANE &&
            (!key_tvalid[lane] || key_tready[lane])) begin
          key_tvalid[lane] <= 1'b1;
          key_tdata[lane]  <= random_key();
        end
        if (!rst && res_valid[lane]) begin
          if (expected[lane].size() == 0) begin
            check(1'b0, $sformatf("lane %0d result without key", lane));
          end else begin
            expect_t head;
            head = expected[lane].pop_front();
            check(result_t'(res_data[lane]) == head.result, $sformatf(
                  "lane %0d vrf result %0h, expected %0h", lane, res_data[lane], head.result));
            check(cycle == head.cycle + LATENCY, $sformatf(
                  "lane %0d latency %0d", lane, cycle - head.cycle));
            taken_count[lane]++;
          end
        end
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  end

  initial begin
    int unsigned waited;
    void'($urandom(SEED));
    check(LATENCY == PLAN_LATENCY, $sformatf("LATENCY is %0d", LATENCY));

    $display("phase 1: reset and initialization");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    waited = 0;
    while (!(key_tready[0] && key_tready[1]) && waited < INIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < INIT_LIMIT, "initialization done");
    $display("initialization took %0d cycles", waited);

    $display("phase 2: backdoor load");
    load_tables();

    $display("phase 3: lookups at full rate");
    offering = 1'b1;
    wait (sent_count[0] == KEYS_PER_LANE && sent_count[1] == KEYS_PER_LANE);
    repeat (LATENCY + 10) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      check(taken_count[lane] == KEYS_PER_LANE, $sformatf(
            "lane %0d %0d results of %0d", lane, taken_count[lane], KEYS_PER_LANE));
      $display("lane %0d: %0d keys, %0d results", lane, sent_count[lane], taken_count[lane]);
      check(admitted[lane].size() == 0, $sformatf("lane %0d epochs not released", lane));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    running = 1'b0;
  end

endmodule
