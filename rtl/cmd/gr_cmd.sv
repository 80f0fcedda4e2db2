// Command queue, dispatch and completion

module gr_cmd
  import gr_pkg::*;
#(
    parameter bit ACL_EN = 1'b0,
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Command stream
    input  logic             cmd_tvalid,
    output logic             cmd_tready,
    input  logic [CMD_W-1:0] cmd_tdata,
    input  logic             cmd_tlast,

    // Completion stream
    output logic             cpl_tvalid,
    input  logic             cpl_tready,
    output logic [CPL_W-1:0] cpl_tdata,

    // Register slave
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq,

    // Engines, status and epoch state
    gr_cmd_if.cmd       route,
    gr_cmd_if.cmd       nhop,
    gr_cmd_if.cmd       acl,
    gr_cmd_if.cmd       cnt,
    gr_csr_if.csr       csr,
    gr_epoch_if.monitor epoch
);

  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned BEAT_W = CMD_W + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned CPL_DEPTH = 16;
  localparam int unsigned CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned DRAIN_DEPTH = 8;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned TIME_W = 16;
  localparam int unsigned OUTSTANDING_W = 6;
  localparam int unsigned INFLIGHT_W = 8;

  typedef struct packed {
    cmd_t   cmd;
    error_e code;
    logic   route;
    logic   nhop;
    logic   acl;
    logic   cnt;
    logic   barrier;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  logic                    init_done;

  // Spread the reset copies over the register groups
  // The register file takes the last CSR_RESETS copies.
  localparam int unsigned OWN_RESETS = CMD_RESETS - CSR_RESETS;

  logic [CMD_RESETS-1:0] group_rst;

  for (genvar group = 0; group < CMD_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  // Input beat queue
  logic                    beat_in_valid;
  logic                    beat_in_ready;
  logic                    beat_valid;
  logic                    beat_ready;
  logic [       CMD_W-1:0] beat_data;
  logic                    beat_last;
  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is left for the bound checker.
  logic [BEAT_COUNT_W-1:0] beat_count;
  // verilator lint_on UNUSEDSIGNAL

  // Take nothing in reset or until initialization is done. The reset term
  // covers the first reset cycle, in which the registered flag is still set.
  assign beat_in_valid = cmd_tvalid && cmd_tready;
  assign cmd_tready = beat_in_ready && init_done && !group_rst[0];

  gr_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_queue (
      .clk      (clk),
      .rst      (group_rst[0]),
      .in_valid (beat_in_valid),
      .in_ready (beat_in_ready),
      .in_data  ({cmd_tlast, cmd_tdata}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({beat_last, beat_data}),
      .count    (beat_count)
  );

  // Decode
  logic   dec_valid;
  logic   dec_ready;
  entry_t dec_entry;

  gr_cmd_decode #(
      .ACL_EN(ACL_EN)
  ) u_decode (
      .clk        (clk),
      .rst        (group_rst[0]),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_last  (beat_last),
      .dec_valid  (dec_valid),
      .dec_ready  (dec_ready),
      .dec_cmd    (dec_entry.cmd),
      .dec_code   (dec_entry.code),
      .dec_route  (dec_entry.route),
      .dec_nhop   (dec_entry.nhop),
      .dec_acl    (dec_entry.acl),
      .dec_cnt    (dec_entry.cnt),
      .dec_barrier(dec_entry.barrier)
  );

  // Register the decoded command with a registered ready toward the decoder
  logic   head_valid;
  logic   head_ready;
  entry_t head;

  gr_skid #(
      .WIDTH(ENTRY_W)
  ) u_head (
      .clk      (clk),
      .rst      (group_rst[0]),
      .in_valid (dec_valid),
      .in_ready (dec_ready),
      .in_data  (dec_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head)
  );

  // Dispatch in order
  logic [OUTSTANDING_W-1:0] route_outstanding;
  logic [OUTSTANDING_W-1:0] nhop_outstanding;
  logic [OUTSTANDING_W-1:0] acl_outstanding;
  logic [OUTSTANDING_W-1:0] cnt_outstanding;
  logic                     route_dispatch;
  logic                     nhop_dispatch;
  logic                     acl_dispatch;
  logic                     cnt_dispatch;
  logic                     engines_idle;
  logic                     local_valid;
  logic                     local_push;
  cpl_t                     local_cpl;

  // Cap the commands held by each engine so that its counter cannot wrap
  assign route.cmd_valid = head_valid && head.route && (route_outstanding != '1);
  assign route.cmd_data = head.cmd;
  assign nhop.cmd_valid = head_valid && head.nhop && (nhop_outstanding != '1);
  assign nhop.cmd_data = head.cmd;
  assign acl.cmd_valid = head_valid && head.acl && (acl_outstanding != '1);
  assign acl.cmd_data = head.cmd;
  assign cnt.cmd_valid = head_valid && head.cnt && (cnt_outstanding != '1);
  assign cnt.cmd_data = head.cmd;
  assign route_dispatch = route.cmd_valid && route.cmd_ready;
  assign nhop_dispatch = nhop.cmd_valid && nhop.cmd_ready;
  assign acl_dispatch = acl.cmd_valid && acl.cmd_ready;
  assign cnt_dispatch = cnt.cmd_valid && cnt.cmd_ready;

  // A barrier waits until every earlier engine completion has been queued
  assign engines_idle = (route_outstanding == '0) && (nhop_outstanding == '0)
      && (acl_outstanding == '0) && (cnt_outstanding == '0);
  assign local_valid = head_valid && !head.route && !head.nhop && !head.acl && !head.cnt
      && (!head.barrier || engines_idle);
  assign head_ready = route_dispatch || nhop_dispatch || acl_dispatch || cnt_dispatch || local_push;

  // Completion made here for errors and barriers
  always_comb begin
    local_cpl = '0;
    local_cpl.code = head.code;
    local_cpl.opcode = head.cmd.opcode;
    local_cpl.tag = head.cmd.tag;
  end

  // Drain delay per engine
  logic [       TIME_W-1:0] now;
  logic                     route_done_valid;
  logic                     route_done_ready;
  cpl_t                     route_done;
  logic                     nhop_done_valid;
  logic                     nhop_done_ready;
  cpl_t                     nhop_done;
  logic                     acl_done_valid;
  logic                     acl_done_ready;
  cpl_t                     acl_done;
  logic                     cnt_done_valid;
  logic                     cnt_done_ready;
  cpl_t                     cnt_done;
  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is left for the bound checker.
  logic [DRAIN_COUNT_W-1:0] route_drain_count;
  logic [DRAIN_COUNT_W-1:0] nhop_drain_count;
  logic [DRAIN_COUNT_W-1:0] acl_drain_count;
  logic [DRAIN_COUNT_W-1:0] cnt_drain_count;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  gr_cmd_drain #(
      .DEPTH (DRAIN_DEPTH),
      .TIME_W(TIME_W)
  ) u_route_drain (
      .clk      (clk),
      .rst      (group_rst[2]),
      .enable   (init_done),
      .now      (now),
      .cpl_valid(route.cpl_valid),
      .cpl_ready(route.cpl_ready),
      .cpl_data (route.cpl_data),
      .out_valid(route_done_valid),
      .out_ready(route_done_ready),
      .out_data (route_done),
      .count    (route_drain_count)
  );

  gr_cmd_drain #(
      .DEPTH (DRAIN_DEPTH),
      .TIME_W(TIME_W)
  ) u_nhop_drain (
      .clk      (clk),
      .rst      (group_rst[3]),
      .enable   (init_done),
      .now      (now),
      .cpl_valid(nhop.cpl_valid),
      .cpl_ready(nhop.cpl_ready),
      .cpl_data (nhop.cpl_data),
      .out_valid(nhop_done_valid),
      .out_ready(nhop_done_ready),
      .out_data (nhop_done),
      .count    (nhop_drain_count)
  );

  if (ACL_EN) begin : g_acl_drain
    gr_cmd_drain #(
        .DEPTH (DRAIN_DEPTH),
        .TIME_W(TIME_W)
    ) u_acl_drain (
        .clk      (clk),
        .rst      (group_rst[2]),
        .enable   (init_done),
        .now      (now),
        .cpl_valid(acl.cpl_valid),
        .cpl_ready(acl.cpl_ready),
        .cpl_data (acl.cpl_data),
        .out_valid(acl_done_valid),
        .out_ready(acl_done_ready),
        .out_data (acl_done),
        .count    (acl_drain_count)
    );

    // Counter reads change nothing that lookups see, so they skip the wait
    gr_cmd_drain #(
        .DEPTH     (DRAIN_DEPTH),
        .TIME_W    (TIME_W),
        .DRAIN_WAIT(1'b0)
    ) u_cnt_drain (
        .clk      (clk),
        .rst      (group_rst[3]),
        .enable   (init_done),
        .now      (now),
        .cpl_valid(cnt.cpl_valid),
        .cpl_ready(cnt.cpl_ready),
        .cpl_data (cnt.cpl_data),
        .out_valid(cnt_done_valid),
        .out_ready(cnt_done_ready),
        .out_data (cnt_done),
        .count    (cnt_drain_count)
    );
  end else begin : g_no_acl_drain
    // verilator lint_off UNUSEDSIGNAL
    // The route build dispatches nothing to these engines.
    logic unused_cpl;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_cpl = ^{acl.cpl_valid, acl.cpl_data, cnt.cpl_valid, cnt.cpl_data,
                          acl_done_ready, cnt_done_ready};
    assign acl.cpl_ready = 1'b0;
    assign cnt.cpl_ready = 1'b0;
    assign acl_done_valid = 1'b0;
    assign acl_done = '0;
    assign cnt_done_valid = 1'b0;
    assign cnt_done = '0;
    assign acl_drain_count = '0;
    assign cnt_drain_count = '0;
  end

  // Completion queue arbitration
  // The grant rotates over the sources, so a busy engine cannot hold off
  // another engine or a local completion.
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned SRC_ROUTE = 0;
  localparam int unsigned SRC_NHOP = 1;
  localparam int unsigned SRC_ACL = 2;
  localparam int unsigned SRC_CNT = 3;
  localparam int unsigned SRC_LOCAL = 4;

  logic                   cpl_push_valid;
  logic                   cpl_queue_valid;
  logic                   cpl_push_ready;
  logic                   cpl_push;
  cpl_t                   cpl_push_data;
  logic [    SOURCES-1:0] cpl_request;
  logic [    SOURCES-1:0] cpl_grant;
  logic [   SOURCE_W-1:0] last_source;
  logic [   SOURCE_W-1:0] grant_source;
  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is left for the bound checker.
  logic [CPL_COUNT_W-1:0] cpl_count;
  // verilator lint_on UNUSEDSIGNAL

  // Present nothing in reset
  assign cpl_tvalid = cpl_queue_valid && !group_rst[5];

  assign cpl_request[SRC_ROUTE] = route_done_valid;
  assign cpl_request[SRC_NHOP] = nhop_done_valid;
  assign cpl_request[SRC_ACL] = acl_done_valid;
  assign cpl_request[SRC_CNT] = cnt_done_valid;
  assign cpl_request[SRC_LOCAL] = local_valid;

  // Pick the first requester after the last one granted
  always_comb begin
    int unsigned source;
    cpl_grant = '0;
    grant_source = last_source;
    for (int unsigned offset = SOURCES; offset >= 1; offset--) begin
      source = 32'(last_source) + offset;
      if (source >= SOURCES) begin
        source -= SOURCES;
      end
      if (cpl_request[source]) begin
        cpl_grant = '0;
        cpl_grant[source] = 1'b1;
        grant_source = SOURCE_W'(source);
      end
    end
  end

  assign cpl_push_valid = |cpl_request;
  assign cpl_push = cpl_push_valid && cpl_push_ready;
  assign route_done_ready = cpl_push_ready && cpl_grant[SRC_ROUTE];
  assign nhop_done_ready = cpl_push_ready && cpl_grant[SRC_NHOP];
  assign acl_done_ready = cpl_push_ready && cpl_grant[SRC_ACL];
  assign cnt_done_ready = cpl_push_ready && cpl_grant[SRC_CNT];
  assign local_push = cpl_push_ready && cpl_grant[SRC_LOCAL];

  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      last_source <= SOURCE_W'(SOURCES - 1);
    end else if (cpl_push) begin
      last_source <= grant_source;
    end
  end

  always_comb begin
    unique case (1'b1)
      cpl_grant[SRC_ROUTE]: cpl_push_data = route_done;
      cpl_grant[SRC_NHOP]: cpl_push_data = nhop_done;
      cpl_grant[SRC_ACL]: cpl_push_data = acl_done;
      cpl_grant[SRC_CNT]: cpl_push_data = cnt_done;
      default: cpl_push_data = local_cpl;
    endcase
  end

  gr_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_queue (
      .clk      (clk),
      .rst      (group_rst[5]),
      .in_valid (cpl_push_valid),
      .in_ready (cpl_push_ready),
      .in_data  (cpl_push_data),
      .out_valid(cpl_queue_valid),
      .out_ready(cpl_tready && !group_rst[5]),
      .out_data (cpl_tdata),
      .count    (cpl_count)
  );

  // Engine commands not yet queued as completions
  always_ff @(posedge clk) begin
    if (group_rst[4]) begin
      route_outstanding <= '0;
      nhop_outstanding  <= '0;
      acl_outstanding   <= '0;
      cnt_outstanding   <= '0;
    end else begin
      route_outstanding <= route_outstanding + OUTSTANDING_W'(route_dispatch)
          - OUTSTANDING_W'(route_done_valid && route_done_ready);
      nhop_outstanding <= nhop_outstanding + OUTSTANDING_W'(nhop_dispatch)
          - OUTSTANDING_W'(nhop_done_valid && nhop_done_ready);
      acl_outstanding <= acl_outstanding + OUTSTANDING_W'(acl_dispatch)
          - OUTSTANDING_W'(acl_done_valid && acl_done_ready);
      cnt_outstanding <= cnt_outstanding + OUTSTANDING_W'(cnt_dispatch)
          - OUTSTANDING_W'(cnt_done_valid && cnt_done_ready);
    end
  end

  // Commands accepted and not yet completed on the stream
  logic                  in_frame;
  logic                  frame_start;
  logic                  cpl_sent;
  logic [INFLIGHT_W-1:0] inflight;

  assign frame_start = cmd_tvalid && cmd_tready && !in_frame;
  assign cpl_sent = cpl_tvalid && cpl_tready;

  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      in_frame <= 1'b0;
      inflight <= '0;
    end else begin
      if (cmd_tvalid && cmd_tready) begin
        in_frame <= !cmd_tlast;
      end
      inflight <= inflight + INFLIGHT_W'(frame_start) - INFLIGHT_W'(cpl_sent);
    end
  end

  // Registers
  gr_reg_if reg_if ();
  logic resp_error;

  gr_axil u_axil (
      .clk           (clk),
      .rst           (group_rst[5]),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .regs          (reg_if.host),
      .resp_error    (resp_error)
  );

  gr_csr #(
      .ACL_EN(ACL_EN),
      .RESETS(CSR_RESETS)
  ) u_csr (
      .clk          (clk),
      .rst          (group_rst[OWN_RESETS+:CSR_RESETS]),
      .regs         (reg_if.regs),
      .resp_error   (resp_error),
      .csr          (csr),
      .epoch        (epoch),
      .cpl_push     (cpl_push),
      .cpl_push_data(cpl_push_data),
      .cpl_sent     (cpl_sent),
      .busy         (inflight != '0),
      .init_done    (init_done),
      .irq          (irq)
  );

endmodule
