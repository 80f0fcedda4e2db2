// RAM wrapper testbench

module tb_gr_ram;

  localparam int unsigned CYCLES = 20000;

  // Shapes: several tile rows and a partly used last row and column
  localparam int unsigned PACK_W = 26;
  localparam int unsigned PACK_D = 300;
  localparam int unsigned PACK_BANKS = 3;
  localparam int unsigned QUAD_W = 16;
  localparam int unsigned QUAD_D = 300;
  localparam int unsigned QUAD_BANKS = 4;
  localparam int unsigned WIDE_W = 70;
  localparam int unsigned WIDE_D = 300;
  localparam int unsigned SP_W = 50;
  localparam int unsigned SP_D = 2500;
  localparam int unsigned PACK_AW = $clog2(PACK_D);
  localparam int unsigned QUAD_AW = $clog2(QUAD_D);
  localparam int unsigned WIDE_AW = $clog2(WIDE_D);
  localparam int unsigned SP_AW = $clog2(SP_D);

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int checks = 0;

  // Packed banks
  logic [PACK_BANKS-1:0] pack_we;
  logic [PACK_AW-1:0] pack_waddr;
  logic [PACK_BANKS-1:0][PACK_W-1:0] pack_wdata;
  logic pack_re;
  logic [PACK_AW-1:0] pack_raddr;
  logic [PACK_BANKS-1:0][PACK_W-1:0] pack_rdata;
  logic [PACK_BANKS-1:0][PACK_W-1:0] pack_expect;
  logic pack_check;
  logic [PACK_W-1:0] pack_model[PACK_BANKS][PACK_D];

  gr_ram_1r1w_pack #(
      .WIDTH(PACK_W),
      .DEPTH(PACK_D),
      .BANKS(PACK_BANKS)
  ) u_pack (
      .clk  (clk),
      .rst  (rst),
      .we   (pack_we),
      .waddr(pack_waddr),
      .wdata(pack_wdata),
      .re   (pack_re),
      .raddr(pack_raddr),
      .rdata(pack_rdata)
  );

  // Four banks to a tile word
  logic [QUAD_BANKS-1:0] quad_we;
  logic [QUAD_AW-1:0] quad_waddr;
  logic [QUAD_BANKS-1:0][QUAD_W-1:0] quad_wdata;
  logic quad_re;
  logic [QUAD_AW-1:0] quad_raddr;
  logic [QUAD_BANKS-1:0][QUAD_W-1:0] quad_rdata;
  logic [QUAD_BANKS-1:0][QUAD_W-1:0] quad_expect;
  logic quad_check;
  logic [QUAD_W-1:0] quad_model[QUAD_BANKS][QUAD_D];

  gr_ram_1r1w_pack #(
      .WIDTH(QUAD_W),
      .DEPTH(QUAD_D),
      .BANKS(QUAD_BANKS)
  ) u_quad (
      .clk  (clk),
      .rst  (rst),
      .we   (quad_we),
      .waddr(quad_waddr),
      .wdata(quad_wdata),
      .re   (quad_re),
      .raddr(quad_raddr),
      .rdata(quad_rdata)
  );

  // Wide one-read one-write
  logic wide_we;
  logic [WIDE_AW-1:0] wide_waddr;
  logic [WIDE_W-1:0] wide_wdata;
  logic wide_re;
  logic [WIDE_AW-1:0] wide_raddr;
  logic [WIDE_W-1:0] wide_rdata;
  logic [WIDE_W-1:0] wide_expect;
  logic wide_check;
  logic [WIDE_W-1:0] wide_model[WIDE_D];

  gr_ram_1r1w #(
      .WIDTH(WIDE_W),
      .DEPTH(WIDE_D)
  ) u_wide (
      .clk  (clk),
      .rst  (rst),
      .we   (wide_we),
      .waddr(wide_waddr),
      .wdata(wide_wdata),
      .re   (wide_re),
      .raddr(wide_raddr),
      .rdata(wide_rdata)
  );

  // Single port
  logic sp_en;
  logic sp_we;
  logic [SP_AW-1:0] sp_addr;
  logic [SP_W-1:0] sp_wdata;
  logic [SP_W-1:0] sp_rdata;
  logic [SP_W-1:0] sp_expect;
  logic sp_check;
  logic [SP_W-1:0] sp_model[SP_D];

  gr_ram_sp #(
      .WIDTH(SP_W),
      .DEPTH(SP_D)
  ) u_sp (
      .clk  (clk),
      .rst  (rst),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  function automatic logic [127:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive random traffic on the falling edge
  task automatic drive();
    pack_we    = PACK_BANKS'($urandom);
    pack_waddr = PACK_AW'($urandom_range(PACK_D - 1));
    for (int bank = 0; bank < PACK_BANKS; bank++) begin
      pack_wdata[bank] = PACK_W'(random_word());
    end
    pack_re    = $urandom_range(3) != 0;
    pack_raddr = ($urandom_range(3) == 0) ? pack_waddr : PACK_AW'($urandom_range(PACK_D - 1));

    quad_we    = QUAD_BANKS'($urandom);
    quad_waddr = QUAD_AW'($urandom_range(QUAD_D - 1));
    for (int bank = 0; bank < QUAD_BANKS; bank++) begin
      quad_wdata[bank] = QUAD_W'(random_word());
    end
    quad_re    = $urandom_range(3) != 0;
    quad_raddr = ($urandom_range(3) == 0) ? quad_waddr : QUAD_AW'($urandom_range(QUAD_D - 1));

    wide_we    = 1'($urandom_range(1));
    wide_waddr = WIDE_AW'($urandom_range(WIDE_D - 1));
    wide_wdata = WIDE_W'(random_word());
    wide_re    = $urandom_range(3) != 0;
    wide_raddr = ($urandom_range(3) == 0) ? wide_waddr : WIDE_AW'($urandom_range(WIDE_D - 1));

    sp_en    = $urandom_range(3) != 0;
    sp_we    = 1'($urandom_range(1));
    sp_addr  = SP_AW'($urandom_range(SP_D - 1));
    sp_wdata = SP_W'(random_word());
  endtask

  // Update the models at the clock edge, reading before writing
  task automatic step();
    pack_check = pack_re;
    for (int bank = 0; bank < PACK_BANKS; bank++) begin
      pack_expect[bank] = pack_model[bank][pack_raddr];
      if (pack_we[bank]) pack_model[bank][pack_waddr] = pack_wdata[bank];
    end

    quad_check = quad_re;
    for (int bank = 0; bank < QUAD_BANKS; bank++) begin
      quad_expect[bank] = quad_model[bank][quad_raddr];
      if (quad_we[bank]) quad_model[bank][quad_waddr] = quad_wdata[bank];
    end

    wide_check  = wide_re;
    wide_expect = wide_model[wide_raddr];
    if (wide_we) wide_model[wide_waddr] = wide_wdata;

    sp_check  = sp_en && !sp_we;
    sp_expect = sp_model[sp_addr];
    if (sp_en && sp_we) sp_model[sp_addr] = sp_wdata;
  endtask

  task automatic compare();
    if (pack_check) begin
      checks++;
      if (pack_rdata !== pack_expect) begin
        errors++;
        if (errors < 10) $display("tb_gr_ram: packed read %h, expected %h", pack_rdata, pack_expect);
      end
    end
    if (quad_check) begin
      checks++;
      if (quad_rdata !== quad_expect) begin
        errors++;
        if (errors < 10) $display("tb_gr_ram: quad read %h, expected %h", quad_rdata, quad_expect);
      end
    end
    if (wide_check) begin
      checks++;
      if (wide_rdata !== wide_expect) begin
        errors++;
        if (errors < 10) $display("tb_gr_ram: wide read %h, expected %h", wide_rdata, wide_expect);
      end
    end
    if (sp_check) begin
      checks++;
      if (sp_rdata !== sp_expect) begin
        errors++;
        if (errors < 10) $display("tb_gr_ram: single-port read %h, expected %h", sp_rdata, sp_expect);
      end
    end
  endtask

  initial begin
    // Reset the stage registers
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Fill every word first, so that each read has a known answer
    $display("tb_gr_ram: filling");
    pack_re = 1'b0;
    quad_re = 1'b0;
    wide_re = 1'b0;
    sp_en   = 1'b0;
    pack_check = 1'b0;
    quad_check = 1'b0;
    wide_check = 1'b0;
    sp_check = 1'b0;
    for (int address = 0; address < SP_D; address++) begin
      @(negedge clk);
      drive();
      pack_re = 1'b0;
      wide_re = 1'b0;
      pack_we = '1;
      pack_waddr = PACK_AW'(address % PACK_D);
      quad_re = 1'b0;
      quad_we = '1;
      quad_waddr = QUAD_AW'(address % QUAD_D);
      wide_we = 1'b1;
      wide_waddr = WIDE_AW'(address % WIDE_D);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = SP_AW'(address);
      @(posedge clk);
      step();
    end

    // Random reads and writes
    $display("tb_gr_ram: %0d random cycles", CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      compare();
      drive();
      @(posedge clk);
      step();
    end
    @(negedge clk);
    compare();

    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_gr_ram: %0d mismatches", errors);
    $finish;
  end

endmodule
