// Gate-level top test at the proof parameter set

`timescale 1ns / 10ps

module gr_fib_gates_tb;

  // Field layout at the proof parameter set
  localparam int KEY_W = 48;
  localparam int RESULT_W = 35;
  localparam int V4_ADDR_W = 2;
  localparam int ADDR_W = 4;
  localparam int NEXT_HOPS = 4;
  localparam int INIT_LIMIT = 20000;
  localparam int RESULT_LIMIT = 200;
  localparam int ROUTES = 8;
  localparam int LOOKUPS = 64;
  localparam int COMMANDS = ROUTES + NEXT_HOPS + 1;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic key_tvalid[2];
  wire  key_tready[2];
  logic [KEY_W-1:0] key_tdata[2];
  wire  res_tvalid[2];
  logic res_tready[2];
  wire  [RESULT_W-1:0] res_tdata[2];

  logic cmd_tvalid = 1'b0;
  wire  cmd_tready;
  logic [127:0] cmd_tdata = '0;
  logic cmd_tlast = 1'b0;
  wire  cpl_tvalid;
  logic cpl_tready = 1'b1;
  wire  [127:0] cpl_tdata;

  logic awvalid = 1'b0;
  wire  awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  wire  wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  wire  bvalid;
  logic bready = 1'b1;
  wire  [1:0] bresp;
  logic arvalid = 1'b0;
  wire  arready;
  logic [11:0] araddr = '0;
  wire  rvalid;
  logic rready = 1'b1;
  wire  [31:0] rdata;
  wire  [1:0] rresp;
  wire  irq;

  gr_fib dut (
      .clk           (clk),
      .rst           (rst),
      .key0_tvalid   (key_tvalid[0]),
      .key0_tready   (key_tready[0]),
      .key0_tdata    (key_tdata[0]),
      .key1_tvalid   (key_tvalid[1]),
      .key1_tready   (key_tready[1]),
      .key1_tdata    (key_tdata[1]),
      .res0_tvalid   (res_tvalid[0]),
      .res0_tready   (res_tready[0]),
      .res0_tdata    (res_tdata[0]),
      .res1_tvalid   (res_tvalid[1]),
      .res1_tready   (res_tready[1]),
      .res1_tdata    (res_tdata[1]),
      .cmd_tvalid    (cmd_tvalid),
      .cmd_tready    (cmd_tready),
      .cmd_tdata     (cmd_tdata),
      .cmd_tlast     (cmd_tlast),
      .cpl_tvalid    (cpl_tvalid),
      .cpl_tready    (cpl_tready),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq)
  );

  always #5 clk = ~clk;

  // Route table of the test
  int unsigned route_vrf[ROUTES];
  int unsigned route_family[ROUTES];
  int unsigned route_len[ROUTES];
  int unsigned route_prefix[ROUTES];
  int unsigned route_nh[ROUTES];
  int unsigned nh_data[NEXT_HOPS];

  initial begin
    route_vrf    = '{0, 0, 0, 0, 0, 1, 1, 1};
    route_family = '{0, 0, 1, 1, 1, 0, 1, 1};
    route_len    = '{1, 2, 0, 3, 4, 0, 2, 1};
    route_prefix = '{2, 3, 0, 6, 7, 0, 8, 0};
    route_nh     = '{1, 2, 3, 0, 2, 0, 1, 3};
    nh_data      = '{4'h5, 4'hA, 4'h3, 4'hC};
  end

  // Sampled state of the current cycle
  int unsigned cycle_count = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  logic key_fire[2];
  logic res_fire[2];
  logic [RESULT_W-1:0] res_seen[2];
  logic cmd_fire;
  logic cpl_fire;
  logic [127:0] cpl_seen;
  logic ar_fire;
  logic r_fire;
  logic [31:0] rdata_seen;
  logic [1:0] rresp_seen;
  logic checking_x = 1'b0;
  logic acl_build = 1'b0;
  logic routes_added = 1'b0;

  // Expected results per lane, in order
  logic [RESULT_W-1:0] expect_result[2][0:255];
  int unsigned expect_head[2] = '{0, 0};
  int unsigned expect_tail[2] = '{0, 0};

  task automatic fail(input string message);
    errors++;
    $display("gates: FAIL cycle %0d: %s", cycle_count, message);
  endtask

  // Check that every control output is known
  // The reduction XOR is unknown when any bit is. Icarus reports a
  // concatenation of nets as unknown under $isunknown, so it is not used.
  task automatic check_known();
    logic [13:0] controls;
    controls = {key_tready[0], key_tready[1], res_tvalid[0], res_tvalid[1], cmd_tready,
                cpl_tvalid, awready, wready, bvalid, arready, rvalid, irq, 2'b00};
    checks++;
    if ((^controls) === 1'bx) begin
      fail($sformatf("unknown control output %b", controls));
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (res_tvalid[lane] === 1'b1 && (^res_tdata[lane]) === 1'bx) begin
        fail($sformatf("lane %0d result with unknown bits %h", lane, res_tdata[lane]));
      end
    end
    if (cpl_tvalid === 1'b1 && (^cpl_tdata) === 1'bx) begin
      fail($sformatf("completion with unknown bits %h", cpl_tdata));
    end
    if (rvalid === 1'b1 && ((^rdata) === 1'bx || (^rresp) === 1'bx)) begin
      fail($sformatf("register read with unknown bits %b resp %b", rdata, rresp));
    end
  endtask

  // Sample one cycle before the clock edge, then step past it
  task automatic step();
    #8;
    if (checking_x) begin
      check_known();
    end
    for (int lane = 0; lane < 2; lane++) begin
      key_fire[lane] = key_tvalid[lane] && (key_tready[lane] === 1'b1);
      res_fire[lane] = res_tready[lane] && (res_tvalid[lane] === 1'b1);
      res_seen[lane] = res_tdata[lane];
    end
    cmd_fire = cmd_tvalid && (cmd_tready === 1'b1);
    cpl_fire = cpl_tready && (cpl_tvalid === 1'b1);
    cpl_seen = cpl_tdata;
    ar_fire = arvalid && (arready === 1'b1);
    r_fire = rready && (rvalid === 1'b1);
    rdata_seen = rdata;
    rresp_seen = rresp;
    @(posedge clk);
    #1;
    cycle_count++;
    for (int lane = 0; lane < 2; lane++) begin
      if (key_fire[lane]) begin
        key_tvalid[lane] = 1'b0;
      end
      if (res_fire[lane]) begin
        check_result(lane, res_seen[lane]);
      end
    end
  endtask

  task automatic check_result(input int lane, input logic [RESULT_W-1:0] result);
    checks++;
    if (expect_head[lane] == expect_tail[lane]) begin
      fail($sformatf("lane %0d unexpected result %h", lane, result));
    end else begin
      if (result !== expect_result[lane][expect_head[lane]]) begin
        fail($sformatf("lane %0d result %h, expected %h", lane, result,
                       expect_result[lane][expect_head[lane]]));
      end
      expect_head[lane]++;
    end
  endtask

  // Reference lookup: the longest added route of the key's VRF and family
  function automatic logic [RESULT_W-1:0] reference(input int unsigned vrf,
                                                    input int unsigned family,
                                                    input int unsigned dst,
                                                    input int unsigned prio);
    int best;
    int unsigned width;
    int unsigned address;
    logic [RESULT_W-1:0] result;
    best = -1;
    width = family ? ADDR_W : V4_ADDR_W;
    address = dst & ((1 << width) - 1);
    for (int route = 0; route < ROUTES; route++) begin
      if (routes_added && route_vrf[route] == vrf && route_family[route] == family &&
          (route_len[route] == 0 ||
           (address >> (width - route_len[route])) ==
           (route_prefix[route] >> (width - route_len[route])))) begin
        if (best < 0 || route_len[route] > route_len[best]) begin
          best = route;
        end
      end
    end
    result = '0;
    result[6:4] = prio[2:0];
    if (best >= 0) begin
      result[1:0] = 2'd1;
      result[7] = (route_len[best] == 0);
      result[10:8] = route_len[best][2:0];
      result[12:11] = route_nh[best][1:0];
      result[34:31] = nh_data[route_nh[best]][3:0];
    end
    return result;
  endfunction

  function automatic logic [KEY_W-1:0] make_key(input int unsigned vrf, input int unsigned family,
                                                input int unsigned dst, input int unsigned src,
                                                input int unsigned prio);
    logic [KEY_W-1:0] key;
    key = '0;
    key[3:0] = dst[3:0];
    key[7:4] = src[3:0];
    key[8] = vrf[0];
    key[9] = family[0];
    key[11:10] = src[1:0];
    key[13:12] = dst[1:0];
    key[21:14] = 8'd6;
    key[30:28] = prio[2:0];
    key[46:31] = 16'd64;
    return key;
  endfunction

  // Register read
  task automatic read_register(input logic [11:0] address, output logic [31:0] value,
                               output logic [1:0] response);
    int unsigned wait_cycles;
    araddr = address;
    arvalid = 1'b1;
    wait_cycles = 0;
    do begin
      step();
      wait_cycles++;
    end while (!ar_fire && wait_cycles < RESULT_LIMIT);
    arvalid = 1'b0;
    while (!r_fire && wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
    end
    if (!r_fire) begin
      fail($sformatf("no answer to the read of 0x%03h", address));
    end
    value = rdata_seen;
    response = rresp_seen;
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] value;
    logic [1:0] response;
    read_register(address, value, response);
    checks++;
    if (value !== expected || response !== 2'b00) begin
      fail($sformatf("register 0x%03h read %h resp %0d, expected %h OKAY", address, value,
                     response, expected));
    end else begin
      $display("gates: register 0x%03h reads %h", address, value);
    end
  endtask

  // Send one command and check its completion
  task automatic send_command(input logic [127:0] beat0, input logic [127:0] beat1,
                              input int beats, input logic [15:0] tag);
    int unsigned wait_cycles;
    logic [7:0] opcode;
    opcode = beat0[7:0];
    beat0[23:8] = tag;
    wait_cycles = 0;
    for (int beat = 0; beat < beats; beat++) begin
      cmd_tdata = (beat == 0) ? beat0 : beat1;
      cmd_tlast = (beat == beats - 1);
      cmd_tvalid = 1'b1;
      do begin
        step();
        wait_cycles++;
      end while (!cmd_fire && wait_cycles < INIT_LIMIT);
    end
    cmd_tvalid = 1'b0;
    cmd_tlast = 1'b0;
    while (!cpl_fire && wait_cycles < INIT_LIMIT) begin
      step();
      wait_cycles++;
    end
    checks++;
    if (!cpl_fire) begin
      fail($sformatf("no completion for opcode %02h tag %0d", opcode, tag));
    end else if (cpl_seen[15:0] !== tag || cpl_seen[23:16] !== opcode ||
                 cpl_seen[31:24] !== 8'd0 || cpl_seen[127:32] !== '0) begin
      fail($sformatf("completion %h for opcode %02h tag %0d", cpl_seen, opcode, tag));
    end
  endtask

  // Offer keys on both lanes until each is taken, and queue their expected results
  task automatic send_keys(input logic [KEY_W-1:0] key0, input logic [RESULT_W-1:0] expect0,
                           input logic [KEY_W-1:0] key1, input logic [RESULT_W-1:0] expect1);
    logic pending[2];
    int unsigned wait_cycles;
    pending = '{1'b1, 1'b1};
    key_tdata[0] = key0;
    key_tdata[1] = key1;
    expect_result[0][expect_tail[0]] = expect0;
    expect_result[1][expect_tail[1]] = expect1;
    expect_tail[0]++;
    expect_tail[1]++;
    wait_cycles = 0;
    while ((pending[0] || pending[1]) && wait_cycles < INIT_LIMIT) begin
      key_tvalid[0] = pending[0];
      key_tvalid[1] = pending[1];
      step();
      wait_cycles++;
      for (int lane = 0; lane < 2; lane++) begin
        if (key_fire[lane]) begin
          pending[lane] = 1'b0;
        end
      end
    end
    key_tvalid = '{1'b0, 1'b0};
    if (pending[0] || pending[1]) begin
      fail("keys not taken");
    end
  endtask

  task automatic drain_results();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((expect_head[0] != expect_tail[0] || expect_head[1] != expect_tail[1]) &&
           wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
    end
    if (expect_head[0] != expect_tail[0] || expect_head[1] != expect_tail[1]) begin
      fail($sformatf("results missing: lane 0 %0d, lane 1 %0d", expect_tail[0] - expect_head[0],
                     expect_tail[1] - expect_head[1]));
    end
  endtask

  initial begin
    logic [31:0] value;
    logic [1:0] response;
    logic [127:0] beat0;
    logic [127:0] beat1;
    int unsigned init_cycles;
    int unsigned key_wait;

    key_tvalid = '{1'b0, 1'b0};
    key_tdata = '{'0, '0};
    res_tready = '{1'b1, 1'b1};
    acl_build = $test$plusargs("acl");

    // Hold reset for eight cycles from unknown state
    $display("gates: reset");
    @(posedge clk);
    #1;
    repeat (8) step();

    // Release reset with a register read and a key on each lane pending
    $display("gates: register read and keys in the first cycle after reset");
    rst = 1'b0;
    checking_x = 1'b1;
    key_tdata[0] = make_key(0, 0, 3, 1, 5);
    key_tdata[1] = make_key(1, 1, 9, 2, 2);
    key_tvalid = '{1'b1, 1'b1};
    expect_result[0][0] = reference(0, 0, 3, 5);
    expect_result[1][0] = reference(1, 1, 9, 2);
    expect_tail = '{1, 1};
    araddr = 12'h000;
    arvalid = 1'b1;
    step();
    checks++;
    if (key_fire[0] || key_fire[1] || cmd_fire) begin
      fail("key or command taken in the first cycle after reset");
    end
    if (!ar_fire) begin
      $display("gates: register read not taken in the first cycle after reset");
    end
    while (!ar_fire) begin
      step();
    end
    arvalid = 1'b0;
    while (!r_fire && cycle_count < 64) begin
      step();
    end
    checks++;
    if (!r_fire || rdata_seen !== 32'h4752_4642 || rresp_seen !== 2'b00) begin
      fail($sformatf("ID read %h resp %0d after reset", rdata_seen, rresp_seen));
    end else begin
      $display("gates: ID reads %h at cycle %0d", rdata_seen, cycle_count);
    end

    // Wait for initialization while the keys wait
    init_cycles = 0;
    key_wait = 0;
    do begin
      read_register(12'h010, value, response);
      init_cycles = cycle_count;
    end while (value[0] !== 1'b1 && cycle_count < INIT_LIMIT);
    checks++;
    if (value[0] !== 1'b1) begin
      fail("initialization not done");
      $finish;
    end
    $display("gates: initialization done by cycle %0d", init_cycles);
    while ((key_tvalid[0] || key_tvalid[1]) && key_wait < RESULT_LIMIT) begin
      step();
      key_wait++;
    end
    checks++;
    if (key_tvalid[0] || key_tvalid[1]) begin
      fail("first keys not taken after initialization");
    end
    drain_results();

    // Identity and build registers
    expect_register(12'h000, 32'h4752_4642);
    expect_register(12'h004, 32'h0001_0000);
    expect_register(12'h008, {8'd1, 8'd2, 8'd2, 7'd0, acl_build});
    expect_register(12'h00C, {8'd2, 8'd1, 8'd1, 8'd2});

    // Write the next hops, then the routes behind a barrier
    $display("gates: next-hop writes, barrier and route adds");
    for (int index = 0; index < NEXT_HOPS; index++) begin
      beat0 = '0;
      beat0[7:0] = 8'h10;
      beat0[47:32] = 16'(index);
      beat1 = '0;
      beat1[63:0] = 64'(nh_data[index]);
      send_command(beat0, beat1, 2, 16'(100 + index));
    end
    beat0 = '0;
    beat0[7:0] = 8'h20;
    send_command(beat0, '0, 1, 16'd200);
    for (int route = 0; route < ROUTES; route++) begin
      beat0 = '0;
      beat0[7:0] = 8'h01;
      beat0[41:32] = 10'(route_vrf[route]);
      beat0[42] = route_family[route][0];
      beat0[50:43] = 8'(route_len[route]);
      beat0[51] = 1'b0;
      beat0[67:52] = 16'(route_nh[route]);
      beat1 = '0;
      beat1[31:0] = route_prefix[route];
      send_command(beat0, beat1, 2, 16'(300 + route));
    end
    routes_added = 1'b1;

    // Look up every address of both VRFs and families on both lanes
    $display("gates: %0d lookups per lane", LOOKUPS);
    for (int index = 0; index < LOOKUPS; index++) begin
      int unsigned vrf;
      int unsigned family;
      int unsigned dst0;
      int unsigned dst1;
      vrf = index[5];
      family = index[4];
      dst0 = index[3:0];
      dst1 = 15 - index[3:0];
      send_keys(make_key(vrf, family, dst0, index, index % 8),
                reference(vrf, family, dst0, index % 8),
                make_key(vrf, family, dst1, index + 3, (index + 3) % 8),
                reference(vrf, family, dst1, (index + 3) % 8));
    end
    drain_results();

    $display("gates: %0d checks, %0d errors, %0d cycles", checks, errors, cycle_count);
    if (errors == 0) begin
      $display("gates: PASS");
    end else begin
      $display("gates: FAIL");
    end
    $finish;
  end

endmodule
