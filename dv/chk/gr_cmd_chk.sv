// Command path checker

module gr_cmd_chk
  import gr_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    // Command and completion streams
    input logic             cmd_tvalid,
    input logic             cmd_tready,
    input logic [CMD_W-1:0] cmd_tdata,
    input logic             cmd_tlast,
    input logic             cpl_tvalid,
    input logic             cpl_tready,
    input logic [CPL_W-1:0] cpl_tdata,

    // Register slave
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // Engine ports
    input logic route_cmd_valid,
    input logic route_cmd_ready,
    input cmd_t route_cmd_data,
    input logic route_cpl_valid,
    input logic route_cpl_ready,
    input cpl_t route_cpl_data,
    input logic nhop_cmd_valid,
    input logic nhop_cmd_ready,
    input cmd_t nhop_cmd_data,
    input logic nhop_cpl_valid,
    input logic nhop_cpl_ready,
    input cpl_t nhop_cpl_data,
    input logic acl_cmd_valid,
    input logic acl_cmd_ready,
    input cmd_t acl_cmd_data,
    input logic acl_cpl_valid,
    input logic acl_cpl_ready,
    input cpl_t acl_cpl_data,
    input logic cnt_cmd_valid,
    input logic cnt_cmd_ready,
    input cmd_t cnt_cmd_data,
    input logic cnt_cpl_valid,
    input logic cnt_cpl_ready,
    input cpl_t cnt_cpl_data,

    // Completion queue input
    input logic cpl_push,
    input logic route_pushed,
    input logic nhop_pushed,
    input logic acl_pushed,
    input logic cnt_pushed,
    input logic local_push,
    input logic barrier_push,
    input logic [3:0] route_drain_count,
    input logic [3:0] nhop_drain_count,
    input logic [3:0] acl_drain_count,
    input logic [3:0] cnt_drain_count,
    input logic [4:0] cpl_request
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst || !reset_seen);

  // Track the beats that the block ports present
  // In the block the ports close as soon as rst rises, and this unit's own
  // reset follows RESET_STAGES cycles later, so a waiting command beat or
  // register request can vanish in that window. A withdrawn or changed beat
  // therefore fails only when no reset reaches the unit within RESET_STAGES
  // cycles.
  localparam int unsigned SOURCES = 4;

  logic [SOURCES-1:0]                     source_valid;
  logic [SOURCES-1:0]                     source_ready;
  logic [SOURCES-1:0][CMD_W:0]            source_data;
  logic [SOURCES-1:0]                     waiting_q;
  logic [SOURCES-1:0][CMD_W:0]            data_q;
  logic [SOURCES-1:0][RESET_STAGES-1:0]   withdrawn_q;

  assign source_valid = {s_axil_arvalid, s_axil_wvalid, s_axil_awvalid, cmd_tvalid};
  assign source_ready = {s_axil_arready, s_axil_wready, s_axil_awready, cmd_tready};
  assign source_data[0] = {cmd_tlast, cmd_tdata};
  assign source_data[1] = (CMD_W + 1)'(s_axil_awaddr);
  assign source_data[2] = (CMD_W + 1)'({s_axil_wstrb, s_axil_wdata});
  assign source_data[3] = (CMD_W + 1)'(s_axil_araddr);

  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      waiting_q   <= '0;
      withdrawn_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        waiting_q[source] <= source_valid[source] && !source_ready[source];
        data_q[source] <= source_data[source];
        withdrawn_q[source] <= {withdrawn_q[source][RESET_STAGES-2:0],
            waiting_q[source] && (!source_valid[source] || source_data[source] != data_q[source])};
      end
    end
  end

  // Stream handshakes: valid is held and the payload is stable until ready
  a_cmd_hold :
  assert property (!withdrawn_q[0][RESET_STAGES-1]);
  a_cpl_hold :
  assert property (cpl_tvalid && !cpl_tready |=> cpl_tvalid && $stable(cpl_tdata));
  a_route_cmd_hold :
  assert property (route_cmd_valid && !route_cmd_ready |=> route_cmd_valid && $stable(
      route_cmd_data
  ));
  a_route_cpl_hold :
  assert property (route_cpl_valid && !route_cpl_ready |=> route_cpl_valid && $stable(
      route_cpl_data
  ));
  a_nhop_cmd_hold :
  assert property (nhop_cmd_valid && !nhop_cmd_ready |=> nhop_cmd_valid && $stable(nhop_cmd_data));
  a_nhop_cpl_hold :
  assert property (nhop_cpl_valid && !nhop_cpl_ready |=> nhop_cpl_valid && $stable(nhop_cpl_data));
  a_acl_cmd_hold :
  assert property (acl_cmd_valid && !acl_cmd_ready |=> acl_cmd_valid && $stable(acl_cmd_data));
  a_acl_cpl_hold :
  assert property (acl_cpl_valid && !acl_cpl_ready |=> acl_cpl_valid && $stable(acl_cpl_data));
  a_cnt_cmd_hold :
  assert property (cnt_cmd_valid && !cnt_cmd_ready |=> cnt_cmd_valid && $stable(cnt_cmd_data));
  a_cnt_cpl_hold :
  assert property (cnt_cpl_valid && !cnt_cpl_ready |=> cnt_cpl_valid && $stable(cnt_cpl_data));

  // AXI4-Lite channels
  a_aw_hold :
  assert property (!withdrawn_q[1][RESET_STAGES-1]);
  a_w_hold :
  assert property (!withdrawn_q[2][RESET_STAGES-1]);
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_ar_hold :
  assert property (!withdrawn_q[3][RESET_STAGES-1]);
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Nothing is accepted in reset and nothing moves before initialization
  a_axil_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_cmd_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !cmd_tready && !cpl_tvalid);
  a_cmd_init :
  assert property (!init_done |->
      !cmd_tready && !route_cmd_valid && !nhop_cmd_valid && !acl_cmd_valid && !cnt_cmd_valid);

  // Each engine port carries only its own opcodes
  a_acl_opcode :
  assert property (acl_cmd_valid |-> acl_cmd_data.opcode inside
      {OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_COMMIT, OP_ACL_DISCARD, OP_ACL_TUPLE});
  a_cnt_opcode :
  assert property (cnt_cmd_valid |-> cnt_cmd_data.opcode == OP_CNT_READ);

  // Running counts
  logic [31:0] commands;
  logic [31:0] completions;
  logic [31:0] route_dispatched;
  logic [31:0] route_returned;
  logic [31:0] route_queued;
  logic [31:0] nhop_dispatched;
  logic [31:0] nhop_returned;
  logic [31:0] nhop_queued;
  logic [31:0] acl_dispatched;
  logic [31:0] acl_returned;
  logic [31:0] acl_queued;
  logic [31:0] cnt_dispatched;
  logic [31:0] cnt_returned;
  logic [31:0] cnt_queued;
  logic        in_frame;

  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      commands <= '0;
      completions <= '0;
      route_dispatched <= '0;
      route_returned <= '0;
      route_queued <= '0;
      nhop_dispatched <= '0;
      nhop_returned <= '0;
      nhop_queued <= '0;
      acl_dispatched <= '0;
      acl_returned <= '0;
      acl_queued <= '0;
      cnt_dispatched <= '0;
      cnt_returned <= '0;
      cnt_queued <= '0;
      in_frame <= 1'b0;
    end else begin
      if (cmd_tvalid && cmd_tready) begin
        in_frame <= !cmd_tlast;
        commands <= commands + 32'(!in_frame);
      end
      completions <= completions + 32'(cpl_push);
      route_dispatched <= route_dispatched + 32'(route_cmd_valid && route_cmd_ready);
      route_returned <= route_returned + 32'(route_cpl_valid && route_cpl_ready);
      route_queued <= route_queued + 32'(route_pushed);
      nhop_dispatched <= nhop_dispatched + 32'(nhop_cmd_valid && nhop_cmd_ready);
      nhop_returned <= nhop_returned + 32'(nhop_cpl_valid && nhop_cpl_ready);
      nhop_queued <= nhop_queued + 32'(nhop_pushed);
      acl_dispatched <= acl_dispatched + 32'(acl_cmd_valid && acl_cmd_ready);
      acl_returned <= acl_returned + 32'(acl_cpl_valid && acl_cpl_ready);
      acl_queued <= acl_queued + 32'(acl_pushed);
      cnt_dispatched <= cnt_dispatched + 32'(cnt_cmd_valid && cnt_cmd_ready);
      cnt_returned <= cnt_returned + 32'(cnt_cpl_valid && cnt_cpl_ready);
      cnt_queued <= cnt_queued + 32'(cnt_pushed);
    end
  end

  // One completion per command, and one push per cycle
  a_no_extra_completion :
  assert property (completions <= commands);
  a_one_push :
  assert property ($onehot0({route_pushed, nhop_pushed, acl_pushed, cnt_pushed, local_push}));
  a_push_source :
  assert property (cpl_push ==
      (route_pushed || nhop_pushed || acl_pushed || cnt_pushed || local_push));

  // Rotating grant: a waiting source is served before any other source is
  // served twice, so it waits through at most four pushes
  logic [4:0] pushed_by;
  logic [2:0] pushes_waited[5];

  assign pushed_by = {local_push, cnt_pushed, acl_pushed, nhop_pushed, route_pushed};

  for (genvar source = 0; source < 5; source++) begin : g_fair
    always_ff @(posedge clk) begin
      if (rst || !cpl_request[source] || pushed_by[source]) begin
        pushes_waited[source] <= '0;
      end else if (cpl_push && (pushes_waited[source] != '1)) begin
        pushes_waited[source] <= pushes_waited[source] + 1'b1;
      end
    end
    a_fair :
    assert property (pushes_waited[source] <= 3'd4);
  end

  // Engine completions are never lost: every accepted one is queued or drains
  a_route_kept :
  assert property (route_returned == route_queued + 32'(route_drain_count));
  a_nhop_kept :
  assert property (nhop_returned == nhop_queued + 32'(nhop_drain_count));
  a_route_no_spurious :
  assert property (route_returned <= route_dispatched);
  a_nhop_no_spurious :
  assert property (nhop_returned <= nhop_dispatched);
  a_acl_kept :
  assert property (acl_returned == acl_queued + 32'(acl_drain_count));
  a_cnt_kept :
  assert property (cnt_returned == cnt_queued + 32'(cnt_drain_count));
  a_acl_no_spurious :
  assert property (acl_returned <= acl_dispatched);
  a_cnt_no_spurious :
  assert property (cnt_returned <= cnt_dispatched);

  // A barrier completes only after every earlier engine completion is queued
  a_barrier_order :
  assert property (barrier_push |->
      (route_queued == route_dispatched) && (nhop_queued == nhop_dispatched)
      && (acl_queued == acl_dispatched) && (cnt_queued == cnt_dispatched));

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_cmd gr_cmd_chk u_gr_cmd_chk (
    .clk              (clk),
    .rst              (&rst),
    .init_done        (init_done),
    .cmd_tvalid       (cmd_tvalid),
    .cmd_tready       (cmd_tready),
    .cmd_tdata        (cmd_tdata),
    .cmd_tlast        (cmd_tlast),
    .cpl_tvalid       (cpl_tvalid),
    .cpl_tready       (cpl_tready),
    .cpl_tdata        (cpl_tdata),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .route_cmd_valid  (route.cmd_valid),
    .route_cmd_ready  (route.cmd_ready),
    .route_cmd_data   (route.cmd_data),
    .route_cpl_valid  (route.cpl_valid),
    .route_cpl_ready  (route.cpl_ready),
    .route_cpl_data   (route.cpl_data),
    .nhop_cmd_valid   (nhop.cmd_valid),
    .nhop_cmd_ready   (nhop.cmd_ready),
    .nhop_cmd_data    (nhop.cmd_data),
    .nhop_cpl_valid   (nhop.cpl_valid),
    .nhop_cpl_ready   (nhop.cpl_ready),
    .nhop_cpl_data    (nhop.cpl_data),
    .acl_cmd_valid    (acl.cmd_valid),
    .acl_cmd_ready    (acl.cmd_ready),
    .acl_cmd_data     (acl.cmd_data),
    .acl_cpl_valid    (acl.cpl_valid),
    .acl_cpl_ready    (acl.cpl_ready),
    .acl_cpl_data     (acl.cpl_data),
    .cnt_cmd_valid    (cnt.cmd_valid),
    .cnt_cmd_ready    (cnt.cmd_ready),
    .cnt_cmd_data     (cnt.cmd_data),
    .cnt_cpl_valid    (cnt.cpl_valid),
    .cnt_cpl_ready    (cnt.cpl_ready),
    .cnt_cpl_data     (cnt.cpl_data),
    .cpl_push         (cpl_push),
    .route_pushed     (route_done_valid && route_done_ready),
    .nhop_pushed      (nhop_done_valid && nhop_done_ready),
    .acl_pushed       (acl_done_valid && acl_done_ready),
    .cnt_pushed       (cnt_done_valid && cnt_done_ready),
    .local_push       (local_push),
    .barrier_push     (local_push && head.barrier),
    .route_drain_count(route_drain_count),
    .nhop_drain_count (nhop_drain_count),
    .acl_drain_count  (acl_drain_count),
    .cnt_drain_count  (cnt_drain_count),
    .cpl_request      (cpl_request)
);
