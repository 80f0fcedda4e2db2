// Top-level port checker

module gr_fib_chk #(
    parameter int unsigned KEY_W      = 400,
    parameter int unsigned RESULT_W   = 128,
    parameter int unsigned BEAT_W     = 128,
`ifdef GR_TB_LATENCY
    parameter int unsigned LATENCY    = `GR_TB_LATENCY,
`else
    parameter int unsigned LATENCY    = 86,
`endif
    parameter int unsigned QUIET_MIN  = 1000,
    parameter int unsigned KEY_WINDOW = 130
) (
    input logic                clk,
    input logic                rst,
    input logic                key0_tvalid,
    input logic                key0_tready,
    input logic [   KEY_W-1:0] key0_tdata,
    input logic                key1_tvalid,
    input logic                key1_tready,
    input logic [   KEY_W-1:0] key1_tdata,
    input logic                res0_tvalid,
    input logic                res0_tready,
    input logic [RESULT_W-1:0] res0_tdata,
    input logic                res1_tvalid,
    input logic                res1_tready,
    input logic [RESULT_W-1:0] res1_tdata,
    input logic                cmd_tvalid,
    input logic                cmd_tready,
    input logic [  BEAT_W-1:0] cmd_tdata,
    input logic                cmd_tlast,
    input logic                cpl_tvalid,
    input logic                cpl_tready,
    input logic [  BEAT_W-1:0] cpl_tdata,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [        11:0] s_axil_awaddr,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [        31:0] s_axil_wdata,
    input logic [         3:0] s_axil_wstrb,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [        11:0] s_axil_araddr,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        31:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                irq
);

  int unsigned failures = 0;
  int unsigned passes = 0;

  function automatic void fail(string what);
    failures++;
    if (failures <= 40) $display("[%0t] FAIL checker: %s", $time, what);
  endfunction

  // Handshake stability
  property held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  key0_held :
  assert property (held(key0_tvalid, key0_tready, 512'(key0_tdata)))
  else fail("key0 valid or data changed before ready");
  key1_held :
  assert property (held(key1_tvalid, key1_tready, 512'(key1_tdata)))
  else fail("key1 valid or data changed before ready");
  res0_held :
  assert property (held(res0_tvalid, res0_tready, 512'(res0_tdata)))
  else fail("res0 valid or data changed before ready");
  res1_held :
  assert property (held(res1_tvalid, res1_tready, 512'(res1_tdata)))
  else fail("res1 valid or data changed before ready");
  cmd_held :
  assert property (held(cmd_tvalid, cmd_tready, 512'({cmd_tlast, cmd_tdata})))
  else fail("cmd valid or data changed before ready");
  cpl_held :
  assert property (held(cpl_tvalid, cpl_tready, 512'(cpl_tdata)))
  else fail("cpl valid or data changed before ready");
  aw_held :
  assert property (held(s_axil_awvalid, s_axil_awready, 512'(s_axil_awaddr)))
  else fail("AW valid or address changed before ready");
  w_held :
  assert property (held(s_axil_wvalid, s_axil_wready, 512'({s_axil_wstrb, s_axil_wdata})))
  else fail("W valid or data changed before ready");
  b_held :
  assert property (held(s_axil_bvalid, s_axil_bready, 512'(s_axil_bresp)))
  else fail("B valid or response changed before ready");
  ar_held :
  assert property (held(s_axil_arvalid, s_axil_arready, 512'(s_axil_araddr)))
  else fail("AR valid or address changed before ready");
  r_held :
  assert property (held(s_axil_rvalid, s_axil_rready, 512'({s_axil_rresp, s_axil_rdata})))
  else fail("R valid or data changed before ready");

  // No transfer while in reset
  reset_quiet :
  assert property (@(posedge clk) rst |-> !(key0_tvalid && key0_tready) &&
      !(key1_tvalid && key1_tready) && !(res0_tvalid && res0_tready) &&
      !(res1_tvalid && res1_tready) && !(cmd_tvalid && cmd_tready) &&
      !(cpl_tvalid && cpl_tready) && !(s_axil_awvalid && s_axil_awready) &&
      !(s_axil_wvalid && s_axil_wready) && !(s_axil_arvalid && s_axil_arready))
  else fail("transfer while rst is high");

  // Ports closed while the reset tree drains
  // Every ready and valid is low while rst is high and in the first
  // RESET_STAGES cycles after it falls, and the register port accepts in the
  // cycle after that. Nothing is checked before the first reset.
  bit reset_seen = 0;
  int unsigned since_fall = 0;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1;
      since_fall <= 0;
    end else if (since_fall <= gr_pkg::RESET_STAGES) begin
      since_fall <= since_fall + 1;
    end
  end

  wire ports_quiet = !key0_tready && !key1_tready && !cmd_tready && !res0_tvalid &&
      !res1_tvalid && !cpl_tvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid;

  reset_closed :
  assert property (@(posedge clk) reset_seen && (rst || since_fall < gr_pkg::RESET_STAGES)
      |-> ports_quiet)
  else fail($sformatf("ready or valid high %0d cycles after rst fell", since_fall));

  reset_open :
  assert property (@(posedge clk) reset_seen && !rst && since_fall == gr_pkg::RESET_STAGES
      |-> s_axil_awready && s_axil_wready && s_axil_arready)
  else fail($sformatf("register port not ready %0d cycles after rst fell", since_fall));

  // Key and command ports stay closed during initialization. A transfer
  // followed by a STATUS read that still shows initialization running is an
  // error, and so is any transfer in the first cycles after reset.
  logic [1:0] reset_age_valid;
  longint since_reset;
  bit activity;
  bit activity_before_read;
  bit status_pending;
  bit read_pending;

  wire           port_activity = (key0_tvalid && key0_tready) || (key1_tvalid && key1_tready) ||
      (cmd_tvalid && cmd_tready) || res0_tvalid || res1_tvalid || cpl_tvalid;

  always @(posedge clk) begin
    if (rst) begin
      since_reset <= 0;
      activity <= 0;
      status_pending <= 0;
      read_pending <= 0;
      activity_before_read <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (port_activity) begin
        activity <= 1;
        if (since_reset < longint'(QUIET_MIN))
          fail($sformatf("key, command or result activity %0d cycles after reset", since_reset));
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_pending <= 1;
        status_pending <= s_axil_araddr == 12'h010;
        activity_before_read <= activity || port_activity;
      end
      if (s_axil_rvalid && s_axil_rready && read_pending) begin
        read_pending <= 0;
        if (status_pending) begin
          if (activity_before_read && !s_axil_rdata[0])
            fail("key, command or result activity before STATUS shows initialization done");
          else passes++;
        end
      end
    end
  end

  // Fixed latency and one result per key, per lane
  longint cycle = 0;
  longint accepted[2][$];
  bit head_presented[2];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void lane_step(int lane, logic key_fire, logic result_valid,
                                    logic result_fire);
    if (accepted[lane].size() == 0) begin
      if (result_valid) fail($sformatf("lane %0d result valid without a key in flight", lane));
    end else begin
      longint due;
      due = accepted[lane][0] + longint'(LATENCY);
      if (result_valid && cycle < due)
        fail($sformatf(
             "lane %0d result early: key at %0d, valid at %0d", lane, accepted[lane][0], cycle));
      if (!head_presented[lane] && cycle == due) begin
        if (!result_valid)
          fail($sformatf(
               "lane %0d result not valid %0d cycles after its key (queue empty)", lane, LATENCY));
        else passes++;
      end
      if (result_valid) head_presented[lane] = 1;
      if (result_fire) begin
        void'(accepted[lane].pop_front());
        head_presented[lane] = 0;
      end
    end
    if (key_fire) accepted[lane].push_back(cycle);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      accepted[0].delete();
      accepted[1].delete();
      head_presented[0] = 0;
      head_presented[1] = 0;
    end else begin
      lane_step(0, key0_tvalid && key0_tready, res0_tvalid, res0_tvalid && res0_tready);
      lane_step(1, key1_tvalid && key1_tready, res1_tvalid, res1_tvalid && res1_tready);
    end
  end

  // The result queue and the intake buffer hold at most 130 keys
  int unsigned in_flight_peak[2];

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rst) in_flight_peak[lane] <= 0;
      else if (accepted[lane].size() > KEY_WINDOW && accepted[lane].size() > in_flight_peak[lane]) begin
        fail($sformatf(
             "lane %0d has %0d keys in flight, more than the %0d of its queue and intake",
             lane,
             accepted[lane].size(),
             KEY_WINDOW
             ));
        in_flight_peak[lane] <= accepted[lane].size();
      end
    end
  end


  // Key ready never depends on key valid in the same cycle
  // Every input moves on the falling edge and the design moves on the rising
  // edge, so ready is sampled 2 ns after each edge. A cycle is checked when a
  // lane's valid changed on the falling edge and no other input moved, apart
  // from the lane's data where valid rose (data is meaningless while valid is
  // low). A ready that differs between the two samples then follows valid
  // through logic, and the check fails. Cycles in which another input moved
  // are not checked, because ready may follow those inputs.
  logic [1:0] ready_rise;
  logic [1:0] valid_rise;
  logic [KEY_W-1:0] data_rise[2];
  logic [1023:0] others_rise;
  int unsigned ready_checks[2];
  int unsigned ready_low_checks[2];

  function automatic logic [1023:0] other_inputs();
    return 1024'({rst, res0_tready, res1_tready, cmd_tvalid, cmd_tdata, cmd_tlast, cpl_tready,
                  s_axil_awvalid, s_axil_awaddr, s_axil_wvalid, s_axil_wdata, s_axil_wstrb,
                  s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_rready});
  endfunction

  always @(posedge clk) begin
    #2;
    ready_rise   = {key1_tready, key0_tready};
    valid_rise   = {key1_tvalid, key0_tvalid};
    data_rise[0] = key0_tdata;
    data_rise[1] = key1_tdata;
    others_rise  = other_inputs();
  end

  always @(negedge clk) begin
    logic [1:0] ready_fall;
    logic [1:0] valid_fall;
    logic [1:0] data_kept;
    #2;
    ready_fall   = {key1_tready, key0_tready};
    valid_fall   = {key1_tvalid, key0_tvalid};
    data_kept[0] = data_rise[0] === key0_tdata;
    data_kept[1] = data_rise[1] === key1_tdata;
    if (!rst && others_rise === other_inputs()) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (valid_rise[lane] !== valid_fall[lane] && valid_rise[1-lane] === valid_fall[1-lane] &&
            data_kept[1-lane] && (data_kept[lane] || valid_fall[lane] === 1'b1)) begin
          if (ready_fall[lane] !== ready_rise[lane])
            fail($sformatf("key%0d ready went from %b to %b when only its valid went from %b to %b",
                           lane, ready_rise[lane], ready_fall[lane], valid_rise[lane],
                           valid_fall[lane]));
          else begin
            passes++;
            ready_checks[lane]++;
            if (ready_rise[lane] === 1'b0) ready_low_checks[lane]++;
          end
        end
      end
    end
  end

endmodule

bind gr_fib gr_fib_chk chk (.*);
