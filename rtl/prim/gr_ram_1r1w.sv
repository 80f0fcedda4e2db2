// One-read one-write RAM wrapper

module gr_ram_1r1w
  import gr_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned WR_LAT = ram_1r1w_lat(WIDTH, DEPTH),
    parameter int unsigned RD_LAT = WR_LAT
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned IN_STAGES = WR_LAT - 1;
  localparam int unsigned OUT_STAGES = RD_LAT - WR_LAT;

  // Reset clears only the enables of stage registers, where there are any
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rst;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rst = rst;

`ifdef GR_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > RAM_MACRO_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic             array_we;
  logic [   AW-1:0] array_waddr;
  logic [WIDTH-1:0] array_wdata;
  logic             array_re;
  logic [   AW-1:0] array_raddr;
  logic [WIDTH-1:0] array_rdata;

  // Register the inputs on their way to the array
  if (IN_STAGES == 0) begin : g_in_direct
    assign array_we    = we;
    assign array_waddr = waddr;
    assign array_wdata = wdata;
    assign array_re    = re;
    assign array_raddr = raddr;
  end else begin : g_in_stage
    logic [IN_STAGES-1:0]            we_q;
    logic [IN_STAGES-1:0]            re_q;
    logic [IN_STAGES-1:0][   AW-1:0] waddr_q;
    logic [IN_STAGES-1:0][WIDTH-1:0] wdata_q;
    logic [IN_STAGES-1:0][   AW-1:0] raddr_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        we_q <= '0;
        re_q <= '0;
      end else begin
        we_q[0] <= we;
        re_q[0] <= re;
        for (int stage = 1; stage < IN_STAGES; stage++) begin
          we_q[stage] <= we_q[stage-1];
          re_q[stage] <= re_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      waddr_q[0] <= waddr;
      wdata_q[0] <= wdata;
      raddr_q[0] <= raddr;
      for (int stage = 1; stage < IN_STAGES; stage++) begin
        waddr_q[stage] <= waddr_q[stage-1];
        wdata_q[stage] <= wdata_q[stage-1];
        raddr_q[stage] <= raddr_q[stage-1];
      end
    end

    assign array_we    = we_q[IN_STAGES-1];
    assign array_waddr = waddr_q[IN_STAGES-1];
    assign array_wdata = wdata_q[IN_STAGES-1];
    assign array_re    = re_q[IN_STAGES-1];
    assign array_raddr = raddr_q[IN_STAGES-1];
  end

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    localparam int unsigned TILE_AW = 7;
    localparam int unsigned COLS = (WIDTH + RF_TILE_W - 1) / RF_TILE_W;
    localparam int unsigned ROWS = (DEPTH + RF_TILE_D - 1) / RF_TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*RF_TILE_W-1:0] tile_rdata;
    logic [COLS*RF_TILE_W-1:0] wdata_padded;
    logic [AW+TILE_AW-1:0] raddr_wide;
    logic [AW+TILE_AW-1:0] waddr_wide;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_padded = (COLS * RF_TILE_W)'(array_wdata);
    assign raddr_wide   = (AW + TILE_AW)'(array_raddr);
    assign waddr_wide   = (AW + TILE_AW)'(array_waddr);

    // Remember which tile row answers
    always_ff @(posedge clk) begin
      if (array_re) begin
        read_row_q <= ROW_W'(raddr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = array_we && ((waddr_wide >> TILE_AW) == row);
      assign row_re = array_re && ((raddr_wide >> TILE_AW) == row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_rdata[row][col*RF_TILE_W+:RF_TILE_W]),
            .wen_in   (row_we),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[TILE_AW-1:0]),
            .waddr_in (waddr_wide[TILE_AW-1:0]),
            .wdata_in (wdata_padded[col*RF_TILE_W+:RF_TILE_W]),
            .wmask_in ({RF_TILE_W{1'b1}})
        );
      end
    end

    assign array_rdata = tile_rdata[read_row_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write, then read the old contents
    always_ff @(posedge clk) begin
      if (array_we) begin
        mem[array_waddr] <= array_wdata;
      end
      if (array_re) begin
        array_rdata <= mem[array_raddr];
      end
    end
  end

  // Register the read data inside the tree
  if (OUT_STAGES == 0) begin : g_out_direct
    assign rdata = array_rdata;
  end else begin : g_out_stage
    logic                             array_rvalid;
    // The last stage's flag has no stage after it
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OUT_STAGES-1:0]            valid_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OUT_STAGES-1:0][WIDTH-1:0] data_q;

    // Mark the cycles in which read data moves down the tree
    always_ff @(posedge clk) begin
      if (rst) begin
        array_rvalid <= 1'b0;
        valid_q      <= '0;
      end else begin
        array_rvalid <= array_re;
        valid_q[0]   <= array_rvalid;
        for (int stage = 1; stage < OUT_STAGES; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (array_rvalid) begin
        data_q[0] <= array_rdata;
      end
      for (int stage = 1; stage < OUT_STAGES; stage++) begin
        if (valid_q[stage-1]) begin
          data_q[stage] <= data_q[stage-1];
        end
      end
    end

    assign rdata = data_q[OUT_STAGES-1];
  end

endmodule
