// Grenoble-FIB top level

module gr_fib
  import gr_pkg::*;
#(
    parameter bit ACL_EN = 1'b0
) (
    input  logic                clk,
    input  logic                rst,

    // Key lanes
    input  logic                key0_tvalid,
    output logic                key0_tready,
    input  logic [   KEY_W-1:0] key0_tdata,
    input  logic                key1_tvalid,
    output logic                key1_tready,
    input  logic [   KEY_W-1:0] key1_tdata,

    // Result lanes
    output logic                res0_tvalid,
    input  logic                res0_tready,
    output logic [RESULT_W-1:0] res0_tdata,
    output logic                res1_tvalid,
    input  logic                res1_tready,
    output logic [RESULT_W-1:0] res1_tdata,

    // Command stream
    input  logic                cmd_tvalid,
    output logic                cmd_tready,
    input  logic [   CMD_W-1:0] cmd_tdata,
    input  logic                cmd_tlast,

    // Completion stream
    output logic                cpl_tvalid,
    input  logic                cpl_tready,
    output logic [   CPL_W-1:0] cpl_tdata,

    // Register slave
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [        11:0] s_axil_awaddr,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic [         1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [        11:0] s_axil_araddr,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,

    output logic                irq
);

  // Unit connections
  gr_csr_if csr_if ();
  gr_epoch_if epoch_if ();
  gr_credit_if credit_if ();
  gr_acl_res_if acl_if ();
  gr_acl_key_if acl_key_if ();
  gr_alloc_if alloc_if ();
  gr_cmd_if route_cmd_if ();
  gr_cmd_if nhop_cmd_if ();
  gr_cmd_if acl_cmd_if ();
  gr_cmd_if cnt_cmd_if ();
  gr_lookup_if lane0_if[LEVELS+1] ();
  gr_lookup_if lane1_if[LEVELS+1] ();
  gr_pool_rd_if rd0_if[LEVELS] ();
  gr_pool_rd_if rd1_if[LEVELS] ();
  gr_pool_ctl_if ctl_if[LEVELS] ();
  logic [LEVELS-1:0] pool_init_done;

  // Reset tree leaves
  // A unit with more reset registers than one leaf may drive takes a range
  // of leaves, one per register group.
  localparam int unsigned LEAF_LKFE = 0;
  localparam int unsigned LEAF_NHOP = 1;
  localparam int unsigned LEAF_CMD = LEAF_NHOP + NHOP_RESETS;
  localparam int unsigned LEAF_BUILD = LEAF_CMD + CMD_RESETS;
  localparam int unsigned LEAF_ALLOC = LEAF_BUILD + BUILD_RESETS;
  localparam int unsigned LEAF_LEVEL = LEAF_ALLOC + ALLOC_RESETS;

  // First leaf of a level stage
  // A pool takes three leaves where its run tables have input stages, which
  // hold reset registers, and one leaf otherwise.
  function automatic int unsigned level_leaf(input int unsigned level);
    int unsigned leaf = LEAF_LEVEL;
    for (int unsigned below = 0; below < level; below++) begin
      leaf += (RUN_WR_LAT[below] > 1) ? 5 : 3;
    end
    return leaf;
  endfunction

  localparam int unsigned LEAF_ACL = level_leaf(LEVELS);
  localparam int unsigned LEAF_ACLUPD = LEAF_ACL + ACL_RESETS;
  localparam int unsigned LEAF_CNT = LEAF_ACLUPD + ACLUPD_RESETS;
  localparam int unsigned RESET_LEAVES = ACL_EN ? LEAF_CNT + CNT_RESETS : LEAF_ACL;

  logic [RESET_LEAVES-1:0] leaf_rst;
  logic                    port_open;

  gr_reset_tree #(
      .LEAVES(RESET_LEAVES),
      .STAGES(RESET_STAGES)
  ) u_reset_tree (
      .clk      (clk),
      .rst      (rst),
      .leaf_rst (leaf_rst),
      .port_open(port_open)
  );

  // Close the ports until the units have left reset
  // Both sides of every handshake are gated, so that a unit takes or gives
  // nothing that the port did not show.
  logic [1:0] key_valid;
  logic [1:0] key_ready;
  logic [1:0] res_valid;
  logic [1:0] res_ready;
  logic       cmd_valid;
  logic       cmd_ready;
  logic       cpl_valid;
  logic       cpl_ready;
  logic       aw_valid;
  logic       aw_ready;
  logic       w_valid;
  logic       w_ready;
  logic       b_valid;
  logic       b_ready;
  logic       ar_valid;
  logic       ar_ready;
  logic       r_valid;
  logic       r_ready;
  logic       irq_raw;

  assign key_valid = {key1_tvalid, key0_tvalid} & {2{port_open}};
  assign key0_tready = key_ready[0] && port_open;
  assign key1_tready = key_ready[1] && port_open;
  assign res0_tvalid = res_valid[0] && port_open;
  assign res1_tvalid = res_valid[1] && port_open;
  assign res_ready = {res1_tready, res0_tready} & {2{port_open}};
  assign cmd_valid = cmd_tvalid && port_open;
  assign cmd_tready = cmd_ready && port_open;
  assign cpl_tvalid = cpl_valid && port_open;
  assign cpl_ready = cpl_tready && port_open;
  assign aw_valid = s_axil_awvalid && port_open;
  assign s_axil_awready = aw_ready && port_open;
  assign w_valid = s_axil_wvalid && port_open;
  assign s_axil_wready = w_ready && port_open;
  assign s_axil_bvalid = b_valid && port_open;
  assign b_ready = s_axil_bready && port_open;
  assign ar_valid = s_axil_arvalid && port_open;
  assign s_axil_arready = ar_ready && port_open;
  assign s_axil_rvalid = r_valid && port_open;
  assign r_ready = s_axil_rready && port_open;
  assign irq = irq_raw && port_open;

  // Intake
  gr_lkfe u_lkfe (
      .clk        (clk),
      .rst        (leaf_rst[LEAF_LKFE]),
      .key0_tvalid(key_valid[0]),
      .key0_tready(key_ready[0]),
      .key0_tdata (key0_tdata),
      .key1_tvalid(key_valid[1]),
      .key1_tready(key_ready[1]),
      .key1_tdata (key1_tdata),
      .csr        (csr_if.lkfe),
      .epoch      (epoch_if.lkfe),
      .credit     (credit_if.lkfe),
      .out0       (lane0_if[0]),
      .out1       (lane1_if[0]),
      .acl_key    (acl_key_if.lkfe)
  );

  // Level stages and pools
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned LEAF = level_leaf(level);
    localparam int unsigned POOL_RESETS = (RUN_WR_LAT[level] > 1) ? 3 : 1;

    gr_walk #(
        .LEVEL(level)
    ) u_walk0 (
        .clk(clk),
        .rst(leaf_rst[LEAF]),
        .in (lane0_if[level]),
        .out(lane0_if[level+1]),
        .rd (rd0_if[level])
    );

    gr_walk #(
        .LEVEL(level)
    ) u_walk1 (
        .clk(clk),
        .rst(leaf_rst[LEAF+1]),
        .in (lane1_if[level]),
        .out(lane1_if[level+1]),
        .rd (rd1_if[level])
    );

    gr_pool #(
        .LEVEL (level),
        .RESETS(POOL_RESETS)
    ) u_pool (
        .clk      (clk),
        .rst      (leaf_rst[LEAF+2+:POOL_RESETS]),
        .rd0      (rd0_if[level]),
        .rd1      (rd1_if[level]),
        .ctl      (ctl_if[level]),
        .init_done(pool_init_done[level])
    );
  end

  assign csr_if.pool_init_done = pool_init_done[0];

  // Classifier, rule engine and rule counters
  if (ACL_EN) begin : g_acl
    gr_acl_tbl_if tbl_if ();
    gr_cnt_if cnt_if ();

    gr_acl #(
        .RESETS(ACL_RESETS)
    ) u_acl (
        .clk(clk),
        .rst(leaf_rst[LEAF_ACL+:ACL_RESETS]),
        .key(acl_key_if.acl),
        .tbl(tbl_if.acl),
        .res(acl_if.acl),
        .cnt(cnt_if.acl)
    );

    gr_aclupd #(
        .RESETS(ACLUPD_RESETS)
    ) u_aclupd (
        .clk(clk),
        .rst(leaf_rst[LEAF_ACLUPD+:ACLUPD_RESETS]),
        .cmd(acl_cmd_if.engine),
        .tbl(tbl_if.upd),
        .csr(csr_if.aclupd)
    );

    gr_cnt #(
        .RESETS(CNT_RESETS)
    ) u_cnt (
        .clk(clk),
        .rst(leaf_rst[LEAF_CNT+:CNT_RESETS]),
        .cmd(cnt_cmd_if.engine),
        .inc(cnt_if.cnt),
        .csr(csr_if.cnt)
    );

  // ACL result of the route build: no rule matches
  end else begin : g_no_acl
    // verilator lint_off UNUSEDSIGNAL
    // The route build has no classifier to take the intake's keys.
    logic unused_key;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_key = ^{acl_key_if.valid, acl_key_if.key};
    assign acl_if.res = '0;
    assign csr_if.acl_init_done = 1'b1;
    assign csr_if.cnt_init_done = 1'b1;
    assign csr_if.acl_tuple = '0;
    assign csr_if.acl_committed_gen = 1'b0;
    assign csr_if.acl_staged = '0;
    assign csr_if.acl_rules = '0;
    assign acl_cmd_if.cmd_ready = 1'b0;
    assign acl_cmd_if.cpl_valid = 1'b0;
    assign acl_cmd_if.cpl_data = '0;
    assign cnt_cmd_if.cmd_ready = 1'b0;
    assign cnt_cmd_if.cpl_valid = 1'b0;
    assign cnt_cmd_if.cpl_data = '0;
  end

  // Resolve and result queues
  gr_nhop #(
      .RESETS(NHOP_RESETS)
  ) u_nhop (
      .clk      (clk),
      .rst      (leaf_rst[LEAF_NHOP+:NHOP_RESETS]),
      .in0      (lane0_if[LEVELS]),
      .in1      (lane1_if[LEVELS]),
      .acl      (acl_if.nhop),
      .epoch    (epoch_if.nhop),
      .credit   (credit_if.nhop),
      .cmd      (nhop_cmd_if.engine),
      .csr      (csr_if.nhop),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data ({res1_tdata, res0_tdata})
  );

  // Command path
  gr_cmd #(
      .ACL_EN(ACL_EN),
      .RESETS(CMD_RESETS)
  ) u_cmd (
      .clk           (clk),
      .rst           (leaf_rst[LEAF_CMD+:CMD_RESETS]),
      .cmd_tvalid    (cmd_valid),
      .cmd_tready    (cmd_ready),
      .cmd_tdata     (cmd_tdata),
      .cmd_tlast     (cmd_tlast),
      .cpl_tvalid    (cpl_valid),
      .cpl_tready    (cpl_ready),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(aw_valid),
      .s_axil_awready(aw_ready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (w_valid),
      .s_axil_wready (w_ready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (b_valid),
      .s_axil_bready (b_ready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(ar_valid),
      .s_axil_arready(ar_ready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (r_valid),
      .s_axil_rready (r_ready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq_raw),
      .route         (route_cmd_if.cmd),
      .nhop          (nhop_cmd_if.cmd),
      .acl           (acl_cmd_if.cmd),
      .cnt           (cnt_cmd_if.cmd),
      .csr           (csr_if.csr),
      .epoch         (epoch_if.monitor)
  );

  // Route rebuilder and allocator
  gr_build #(
      .RESETS(BUILD_RESETS)
  ) u_build (
      .clk  (clk),
      .rst  (leaf_rst[LEAF_BUILD+:BUILD_RESETS]),
      .cmd  (route_cmd_if.engine),
      .ctl  (ctl_if),
      .alloc(alloc_if.build),
      .csr  (csr_if.build)
  );

  gr_alloc #(
      .RESETS(ALLOC_RESETS)
  ) u_alloc (
      .clk  (clk),
      .rst  (leaf_rst[LEAF_ALLOC+:ALLOC_RESETS]),
      .alloc(alloc_if.alloc),
      .epoch(epoch_if.alloc),
      .csr  (csr_if.alloc)
  );

endmodule
