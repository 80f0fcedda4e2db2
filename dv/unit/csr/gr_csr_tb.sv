// Error count unit testbench

module gr_csr_tb;
  import gr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000;
  localparam logic [11:0] ERR_LOG_ADDRESS = 12'h014;
  localparam logic [11:0] ERR_COUNT_ADDRESS = 12'h018;
  localparam logic [31:0] COUNT_LIMIT = 32'hFFFF_FFFF;
  localparam int unsigned READ_WAIT = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  string case_name = "";

  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d in %s", cycle, case_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Device under test
  gr_reg_if reg_if ();
  gr_csr_if csr_if ();
  gr_epoch_if epoch_if ();
  logic resp_error;
  logic cpl_push;
  cpl_t cpl_push_data;
  logic cpl_sent;
  logic init_done;
  logic irq;

  gr_csr #(
      .ACL_EN(1'b0)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .regs         (reg_if.regs),
      .resp_error   (resp_error),
      .csr          (csr_if.csr),
      .epoch        (epoch_if.monitor),
      .cpl_push     (cpl_push),
      .cpl_push_data(cpl_push_data),
      .cpl_sent     (cpl_sent),
      .busy         (1'b0),
      .init_done    (init_done),
      .irq          (irq)
  );

  // Bookkeeping
  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("  FAIL [%s] cycle %0d: %s", case_name, cycle, what);
    end
  endfunction

  function automatic void case_begin(input string name);
    case_name = name;
    $display("[cycle %0d] %s (%0d passed, %0d failed so far)", cycle, name, passed, failed);
  endfunction

  // Units around the register block, idle and initialized
  task automatic tie_inputs();
    csr_if.pool_init_done = 1'b1;
    csr_if.nhop_init_done = 1'b1;
    csr_if.alloc_init_done = 1'b1;
    csr_if.acl_init_done = 1'b1;
    csr_if.cnt_init_done = 1'b1;
    csr_if.acl_tuple = '0;
    csr_if.acl_committed_gen = 1'b0;
    csr_if.acl_staged = '0;
    csr_if.acl_rules = '0;
    csr_if.node_used = '0;
    csr_if.run_used = '0;
    csr_if.limbo_used = '0;
    csr_if.reserve_level = '0;
    csr_if.epoch_inflight = '0;
    epoch_if.epoch = '0;
    epoch_if.admit = '0;
    epoch_if.release_valid = '0;
    epoch_if.release_epoch = '0;
    reg_if.req = 1'b0;
    reg_if.write = 1'b0;
    reg_if.addr = '0;
    reg_if.wdata = '0;
    reg_if.wstrb = '0;
    cpl_push = 1'b0;
    cpl_push_data = '0;
    cpl_sent = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst = 1'b1;
    repeat (length) @(negedge clk);
    rst = 1'b0;
  endtask

  // Read one register, with its data one cycle after the request
  task automatic read_register(input logic [11:0] address, output logic [31:0] value);
    int unsigned waited;
    @(negedge clk);
    reg_if.req = 1'b1;
    reg_if.write = 1'b0;
    reg_if.addr = address;
    @(negedge clk);
    reg_if.req = 1'b0;
    waited = 0;
    while (reg_if.rvalid !== 1'b1 && waited < READ_WAIT) begin
      @(negedge clk);
      waited++;
    end
    check(reg_if.rvalid === 1'b1, $sformatf("read of %03h not answered within %0d cycles",
                                            address, READ_WAIT));
    value = reg_if.rdata;
  endtask

  task automatic expect_count(input logic [31:0] expected, input string what);
    logic [31:0] value;
    read_register(ERR_COUNT_ADDRESS, value);
    check(value === expected, $sformatf("%s: ERR_COUNT expected %08h, read %08h", what, expected,
                                        value));
  endtask

  task automatic expect_log(input logic [15:0] tag, input error_e code, input string what);
    logic [31:0] value;
    logic [31:0] expected;
    expected = {tag, 8'(OP_ECMP_ADD), 8'(code)};
    read_register(ERR_LOG_ADDRESS, value);
    check(value === expected, $sformatf("%s: ERR_LOG expected %08h, read %08h", what, expected,
                                        value));
  endtask

  // Completion entering the queue and leaving the port two cycles later
  task automatic complete(input error_e code, input logic [15:0] tag);
    @(negedge clk);
    cpl_push = 1'b1;
    cpl_push_data = '0;
    cpl_push_data.code = code;
    cpl_push_data.opcode = OP_ECMP_ADD;
    cpl_push_data.tag = tag;
    @(negedge clk);
    cpl_push = 1'b0;
    @(negedge clk);
    cpl_sent = 1'b1;
    @(negedge clk);
    cpl_sent = 1'b0;
  endtask

  // Place a count in the count register, because no parameter or port presets it
  task automatic deposit(input logic [31:0] value);
    @(negedge clk);
    u_dut.err_count = value;
    expect_count(value, $sformatf("deposit of %08h", value));
  endtask

  // Cases
  task automatic case_reset_value();
    logic [31:0] value;
    case_begin("reset value");
    expect_count(32'd0, "after reset");
    read_register(ERR_LOG_ADDRESS, value);
    check(value === 32'd0, $sformatf("ERR_LOG after reset: read %08h", value));
  endtask

  task automatic case_from_zero();
    case_begin("count from zero");
    for (int unsigned n = 1; n <= 3; n++) begin
      complete(ERR_NOT_MEMBER, 16'(n));
      expect_count(n, $sformatf("error %0d", n));
    end
    complete(ERR_NONE, 16'h00AA);
    expect_count(3, "success after three errors");
    expect_log(16'd3, ERR_NOT_MEMBER, "after a success");
  endtask

  task automatic case_carry();
    case_begin("carry into the upper half");
    deposit(32'h0000_FFFE);
    complete(ERR_GROUP_FULL, 16'h0101);
    expect_count(32'h0000_FFFF, "first error from 0000fffe");
    complete(ERR_GROUP_FULL, 16'h0102);
    expect_count(32'h0001_0000, "second error from 0000fffe");
    deposit(32'hFFFE_FFFF);
    complete(ERR_GROUP_FULL, 16'h0103);
    expect_count(32'hFFFF_0000, "error from fffeffff");
  endtask

  task automatic case_saturate_single();
    logic [31:0] expected;
    case_begin("saturation one error at a time");
    deposit(32'hFFFF_FFFB);
    expected = 32'hFFFF_FFFB;
    for (int n = 0; n < 16; n++) begin
      error_e code;
      code = n % 2 == 0 ? ERR_MEMBER_EXISTS : ERR_BAD_FIELD;
      complete(code, 16'(16'h0200 + n));
      if (expected != COUNT_LIMIT) expected++;
      expect_count(expected, $sformatf("error %0d from fffffffb", n + 1));
      expect_log(16'(16'h0200 + n), code, $sformatf("error %0d from fffffffb", n + 1));
      if (n % 4 == 3) begin
        complete(ERR_NONE, 16'(16'h0300 + n));
        expect_count(expected, $sformatf("success after error %0d", n + 1));
      end
    end
  endtask

  // Errors in every cycle with ERR_COUNT read in every cycle
  task automatic case_saturate_burst();
    localparam int unsigned BURST = 16;
    logic [31:0] seen[$];
    bit ordered;
    case_begin("saturation with an error in every cycle");
    deposit(32'hFFFF_FFFD);

    // Push in every cycle, send two cycles behind, read in every cycle
    for (int unsigned t = 0; t < BURST + 6; t++) begin
      @(negedge clk);
      if (reg_if.rvalid === 1'b1) seen.push_back(reg_if.rdata);
      cpl_push = t < BURST;
      cpl_push_data = '0;
      cpl_push_data.code = ERR_BAD_FRAME;
      cpl_push_data.opcode = OP_ECMP_ADD;
      cpl_push_data.tag = 16'(16'h0400 + t);
      cpl_sent = t >= 2 && t < BURST + 2;
      reg_if.req = 1'b1;
      reg_if.write = 1'b0;
      reg_if.addr = ERR_COUNT_ADDRESS;
    end
    reg_if.req = 1'b0;
    cpl_push = 1'b0;
    repeat (READ_WAIT) begin
      @(negedge clk);
      if (reg_if.rvalid === 1'b1) seen.push_back(reg_if.rdata);
    end

    // Every read lies between the deposit and the limit and never goes down
    check(seen.size() >= BURST, $sformatf("%0d reads answered during the burst", seen.size()));
    ordered = 1;
    foreach (seen[i]) begin
      if (seen[i] < 32'hFFFF_FFFD) ordered = 0;
      if (i > 0 && seen[i] < seen[i-1]) ordered = 0;
    end
    check(ordered, $sformatf("reads during the burst rise from fffffffd and never wrap: %p", seen));
    check(seen.size() != 0 && seen[$] === COUNT_LIMIT,
          $sformatf("last read of the burst expected %08h", COUNT_LIMIT));
    expect_count(COUNT_LIMIT, "after the burst");
    expect_log(16'(32'h0400 + BURST - 1), ERR_BAD_FRAME, "after the burst");
  endtask

  task automatic case_reset_clears();
    case_begin("reset after saturation");
    apply_reset(3);
    expect_count(32'd0, "after reset");
    complete(ERR_UNSUPPORTED, 16'h0500);
    expect_count(32'd1, "first error after reset");
  endtask

  initial begin
    $display("gr_csr unit test: ERR_COUNT saturation");
    tie_inputs();
    apply_reset(4);
    case_reset_value();
    case_from_zero();
    case_carry();
    case_saturate_single();
    case_saturate_burst();
    case_reset_clears();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "error count tests failed");
    $finish;
  end

endmodule
