// Route-ACL block smoke test

module gr_fib_acl_smoke_tb;
  import gr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 60_000;
  localparam int unsigned INIT_BOUND = 6500;
  localparam int unsigned LATENCY_SPEC = 86;

  // Key and result fields, by bit position
  localparam int unsigned KEY_SRC = 128;
  localparam int unsigned KEY_VRF = 256;
  localparam int unsigned KEY_FAMILY = 266;
  localparam int unsigned KEY_SPORT = 267;
  localparam int unsigned KEY_DPORT = 283;
  localparam int unsigned KEY_PROTOCOL = 299;
  localparam int unsigned KEY_DSCP = 307;
  localparam int unsigned KEY_PRIO = 313;
  localparam int unsigned KEY_LENGTH = 316;

  localparam logic [1:0] RESULT_MISS = 2'd0;
  localparam logic [1:0] RESULT_HIT = 2'd1;
  localparam logic [1:0] RESULT_DENY = 2'd2;

  localparam logic [7:0] OP_ROUTE = 8'h01;
  localparam logic [7:0] OP_NEXT_HOP = 8'h10;
  localparam logic [7:0] OP_INSERT = 8'h30;
  localparam logic [7:0] OP_COMMIT = 8'h32;
  localparam logic [7:0] OP_TUPLE = 8'h34;
  localparam logic [7:0] OP_COUNTER = 8'h40;

  localparam logic [63:0] HOP_DATA = 64'h1122_3344_5566_7788;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d, %0d checks, %0d errors", cycle, checks, errors);
      $fatal(1, "watchdog");
    end
  end

  // Device under test
  logic                key0_tvalid = 1'b0;
  logic                key0_tready;
  logic [   KEY_W-1:0] key0_tdata = '0;
  logic                key1_tvalid = 1'b0;
  logic                key1_tready;
  logic [   KEY_W-1:0] key1_tdata = '0;
  logic                res0_tvalid;
  logic [RESULT_W-1:0] res0_tdata;
  logic                res1_tvalid;
  logic [RESULT_W-1:0] res1_tdata;
  logic                cmd_tvalid = 1'b0;
  logic                cmd_tready;
  logic [   CMD_W-1:0] cmd_tdata = '0;
  logic                cmd_tlast = 1'b0;
  logic                cpl_tvalid;
  logic [   CPL_W-1:0] cpl_tdata;
  logic                arvalid = 1'b0;
  logic                arready;
  logic [        11:0] araddr = '0;
  logic                rvalid;
  logic [        31:0] rdata;
  logic [         1:0] rresp;
  logic                awready;
  logic                wready;
  logic                bvalid;
  logic [         1:0] bresp;
  logic                irq;

  gr_fib #(
      .ACL_EN(1'b1)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .key0_tvalid   (key0_tvalid),
      .key0_tready   (key0_tready),
      .key0_tdata    (key0_tdata),
      .key1_tvalid   (key1_tvalid),
      .key1_tready   (key1_tready),
      .key1_tdata    (key1_tdata),
      .res0_tvalid   (res0_tvalid),
      .res0_tready   (1'b1),
      .res0_tdata    (res0_tdata),
      .res1_tvalid   (res1_tvalid),
      .res1_tready   (1'b1),
      .res1_tdata    (res1_tdata),
      .cmd_tvalid    (cmd_tvalid),
      .cmd_tready    (cmd_tready),
      .cmd_tdata     (cmd_tdata),
      .cmd_tlast     (cmd_tlast),
      .cpl_tvalid    (cpl_tvalid),
      .cpl_tready    (1'b1),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(awready),
      .s_axil_awaddr ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("  ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Collect completions and results as they leave
  logic [CPL_W-1:0] completions[$];
  logic [RESULT_W-1:0] results[$];
  longint result_cycles[$];

  always @(posedge clk) begin
    if (!rst && cpl_tvalid) completions.push_back(cpl_tdata);
    if (!rst && res0_tvalid) begin
      results.push_back(res0_tdata);
      result_cycles.push_back(cycle);
    end
    if (!rst && res1_tvalid) check(1'b0, "result on lane 1, which was sent no key");
  end

  // Register read
  task automatic read_register(input logic [11:0] address, output logic [31:0] value);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    value = rdata;
  endtask

  // Send one command and wait for its completion
  task automatic command(input logic [CMD_W-1:0] beats[$], output logic [CPL_W-1:0] cpl);
    int waited;
    foreach (beats[index]) begin
      @(negedge clk);
      cmd_tvalid = 1'b1;
      cmd_tdata  = beats[index];
      cmd_tlast  = (index == beats.size() - 1);
      do @(posedge clk); while (!cmd_tready);
    end
    @(negedge clk);
    cmd_tvalid = 1'b0;
    cmd_tlast  = 1'b0;
    waited = 0;
    while ((completions.size() == 0) && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    check(completions.size() != 0, $sformatf("no completion for opcode %h", beats[0][7:0]));
    cpl = (completions.size() != 0) ? completions.pop_front() : '0;
    $display("[cycle %0d] opcode %h completed in %0d cycles: code %0d, no change %0d",
             cycle, beats[0][7:0], waited, cpl[31:24], cpl[32]);
  endtask

  function automatic logic [CMD_W-1:0] head(input logic [7:0] opcode, input logic [15:0] tag);
    logic [CMD_W-1:0] beat;
    beat = '0;
    beat[7:0] = opcode;
    beat[23:8] = tag;
    return beat;
  endfunction

  // IPv4 key on VRF 0 from 192.0.2.1
  function automatic logic [KEY_W-1:0] make_key(input logic [31:0] dst, input logic [15:0] dport,
                                                input logic [7:0] protocol, input logic [2:0] prio,
                                                input logic [15:0] length);
    logic [KEY_W-1:0] key;
    key = '0;
    key[31:0] = dst;
    key[KEY_SRC+:32] = 32'hC000_0201;
    key[KEY_VRF+:10] = '0;
    key[KEY_FAMILY] = 1'b0;
    key[KEY_SPORT+:16] = 16'd40000;
    key[KEY_DPORT+:16] = dport;
    key[KEY_PROTOCOL+:8] = protocol;
    key[KEY_DSCP+:6] = 6'd10;
    key[KEY_PRIO+:3] = prio;
    key[KEY_LENGTH+:16] = length;
    return key;
  endfunction

  // Send one key on lane 0 and return its result
  task automatic lookup(input logic [KEY_W-1:0] key, output logic [RESULT_W-1:0] result);
    longint sent;
    int waited;
    @(negedge clk);
    key0_tvalid = 1'b1;
    key0_tdata  = key;
    do @(posedge clk); while (!key0_tready);
    sent = cycle;
    @(negedge clk);
    key0_tvalid = 1'b0;
    waited = 0;
    while ((results.size() == 0) && (waited < 500)) begin
      @(negedge clk);
      waited++;
    end
    check(results.size() != 0, "no result");
    result = (results.size() != 0) ? results.pop_front() : '0;
    if (result_cycles.size() != 0) begin
      longint latency;
      latency = result_cycles.pop_front() - sent;
      check(latency == LATENCY_SPEC, $sformatf("latency %0d cycles", latency));
    end
  endtask

  task automatic check_result(input string name, input logic [RESULT_W-1:0] result,
                              input logic [1:0] status, input bit acl_hit, input logic [2:0] tclass,
                              input logic [15:0] rule, input logic [7:0] length);
    $display("[cycle %0d] %s: status %0d, ACL hit %0d, class %0d, length %0d, next hop %0d, rule %0d",
             cycle, name, result[1:0], result[3], result[6:4], result[15:8], result[31:16],
             result[47:32]);
    check(result[1:0] == status, $sformatf("%s: status %0d, expected %0d", name, result[1:0], status));
    check(result[3] == acl_hit, $sformatf("%s: ACL hit %0d, expected %0d", name, result[3], acl_hit));
    check(result[6:4] == tclass, $sformatf("%s: class %0d, expected %0d", name, result[6:4], tclass));
    check(result[47:32] == rule, $sformatf("%s: rule %0d, expected %0d", name, result[47:32], rule));
    if (status == RESULT_HIT) begin
      check((result[15:8] == length) && (result[31:16] == 16'd5) && (result[127:64] == HOP_DATA),
            $sformatf("%s: route fields %h", name, result));
    end else begin
      check((result[2] == 1'b0) && (result[31:7] == '0) && (result[63:48] == '0) &&
            (result[127:64] == '0), $sformatf("%s: fields not cleared %h", name, result));
    end
  endtask

  // Rule on VRF 0, IPv4, any source, destination 10.0.0.0/8, TCP, one destination port
  function automatic void make_rule(input logic [4:0] table_index, input logic [15:0] id,
                                    input logic [15:0] rank, input logic [1:0] action,
                                    input logic [2:0] tclass, input logic [15:0] dport,
                                    input logic [15:0] tag, ref logic [CMD_W-1:0] beats[$]);
    logic [CMD_W-1:0] beat;
    beats.delete();
    beat = head(OP_INSERT, tag);
    beat[36:32] = table_index;
    beat[55:40] = id;
    beat[71:56] = rank;
    beat[73:72] = action;
    beat[93:91] = tclass;
    beat[105:96] = '0;
    beat[106] = 1'b0;
    beats.push_back(beat);
    beats.push_back('0);
    beats.push_back(CMD_W'(32'h0A00_0000));
    beat = '0;
    beat[7:0] = 8'd0;
    beat[15:8] = 8'd8;
    beat[31:16] = 16'd0;
    beat[47:32] = 16'hFFFF;
    beat[63:48] = dport;
    beat[79:64] = dport;
    beat[87:80] = 8'd6;
    beat[88] = 1'b0;
    beat[95] = 1'b1;
    beat[99] = 1'b1;
    beats.push_back(beat);
  endfunction

  initial begin
    logic [CMD_W-1:0] beats[$];
    logic [CPL_W-1:0] cpl;
    logic [RESULT_W-1:0] result;
    logic [31:0] status;
    longint released;

    $display("route-ACL block smoke test");

    // Reset and wait for initialization
    repeat (4) @(negedge clk);
    rst = 1'b0;
    released = cycle;
    status = '0;
    while (!status[0] && (cycle - released < 2 * INIT_BOUND)) begin
      read_register(12'h010, status);
    end
    $display("[cycle %0d] STATUS %h, %0d cycles after reset", cycle, status, cycle - released);
    check(status[0] && status[5] && status[6], "initialization did not finish");
    check(cycle - released <= INIT_BOUND + 8, "initialization took too long");
    read_register(12'h008, status);
    check(status[0], "BUILD does not report ACL_EN");

    // Install next hop 5 and the route 10.0.0.0/8
    beats = {head(OP_NEXT_HOP, 16'd1)};
    beats[0][47:32] = 16'd5;
    beats.push_back(CMD_W'(HOP_DATA));
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_NEXT_HOP, 16'd1}, "next-hop write failed");

    beats = {head(OP_ROUTE, 16'd2)};
    beats.push_back(CMD_W'(32'h0A00_0000));
    beats[0][42] = 1'b0;
    beats[0][50:43] = 8'd8;
    beats[0][67:52] = 16'd5;
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_ROUTE, 16'd2}, "route add failed");

    // Set the tuple of table 3: IPv4, destination /8, protocol exact
    beats = {head(OP_TUPLE, 16'd3)};
    beats[0][36:32] = 5'd3;
    beats[0][40+:20] = {1'b0, 1'b0, 1'b1, 1'b0, 8'd8, 8'd0};
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_TUPLE, 16'd3}, "tuple command failed");
    read_register(12'h200 + 12'd12, status);
    check(status == 32'h0002_0800, $sformatf("ACL_TUPLE[3] reads %h", status));

    // Insert a remark rule for port 80 and a deny rule for port 443
    make_rule(5'd3, 16'd77, 16'd10, 2'd3, 3'd5, 16'd80, 16'd4, beats);
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_INSERT, 16'd4}, "remark rule insert failed");
    make_rule(5'd3, 16'd78, 16'd20, 2'd1, 3'd0, 16'd443, 16'd5, beats);
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_INSERT, 16'd5}, "deny rule insert failed");

    // Staged rules stay invisible
    lookup(make_key(32'h0A01_0203, 16'd80, 8'd6, 3'd2, 16'd100), result);
    check_result("port 80 before commit", result, RESULT_HIT, 1'b0, 3'd2, 16'd0, 8'd8);

    beats = {head(OP_COMMIT, 16'd6)};
    command(beats, cpl);
    check(cpl[32:0] == {1'b0, 8'd0, OP_COMMIT, 16'd6}, "commit failed or saw no change");
    read_register(12'h060, status);
    check(status == 32'h0002_0001, $sformatf("ACL_STATE reads %h", status));

    // Matching and non-matching keys
    lookup(make_key(32'h0A01_0203, 16'd80, 8'd6, 3'd2, 16'd100), result);
    check_result("port 80", result, RESULT_HIT, 1'b1, 3'd5, 16'd77, 8'd8);
    lookup(make_key(32'h0AFF_0001, 16'd80, 8'd6, 3'd1, 16'd1500), result);
    check_result("port 80 again", result, RESULT_HIT, 1'b1, 3'd5, 16'd77, 8'd8);
    lookup(make_key(32'h0A01_0203, 16'd81, 8'd6, 3'd2, 16'd100), result);
    check_result("port 81", result, RESULT_HIT, 1'b0, 3'd2, 16'd0, 8'd8);
    lookup(make_key(32'h0A01_0203, 16'd80, 8'd17, 3'd4, 16'd100), result);
    check_result("UDP port 80", result, RESULT_HIT, 1'b0, 3'd4, 16'd0, 8'd8);
    lookup(make_key(32'h0B01_0203, 16'd80, 8'd6, 3'd3, 16'd100), result);
    check_result("outside 10/8", result, RESULT_MISS, 1'b0, 3'd3, 16'd0, 8'd0);
    lookup(make_key(32'h0A01_0203, 16'd443, 8'd6, 3'd6, 16'd64), result);
    check_result("port 443", result, RESULT_DENY, 1'b1, 3'd6, 16'd78, 8'd0);

    // Read and clear the counters of both rules
    beats = {head(OP_COUNTER, 16'd7)};
    beats[0][55:40] = 16'd77;
    command(beats, cpl);
    check(cpl[31:0] == {8'd0, OP_COUNTER, 16'd7}, "counter read failed");
    check((cpl[79:48] == 32'd2) && (cpl[127:80] == 48'd1600),
          $sformatf("rule 77 counted %0d packets, %0d bytes", cpl[79:48], cpl[127:80]));
    command(beats, cpl);
    check((cpl[79:48] == 32'd0) && (cpl[127:80] == 48'd0),
          $sformatf("rule 77 not cleared: %0d packets, %0d bytes", cpl[79:48], cpl[127:80]));
    beats[0][55:40] = 16'd78;
    command(beats, cpl);
    check((cpl[79:48] == 32'd1) && (cpl[127:80] == 48'd64),
          $sformatf("rule 78 counted %0d packets, %0d bytes", cpl[79:48], cpl[127:80]));

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "smoke test failed");
    end
    $finish;
  end

endmodule
