// One-read one-write RAM wrapper

module gr_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

`ifdef GR_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > MACRO_MIN_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_D = 128;
    localparam int unsigned TILE_AW = 7;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [COLS*TILE_W-1:0] wdata_padded;
    logic [AW+TILE_AW-1:0] raddr_wide;
    logic [AW+TILE_AW-1:0] waddr_wide;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_padded = (COLS * TILE_W)'(wdata);
    assign raddr_wide   = (AW + TILE_AW)'(raddr);
    assign waddr_wide   = (AW + TILE_AW)'(waddr);

    // Remember which tile row answers
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= ROW_W'(raddr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && ((waddr_wide >> TILE_AW) == row);
      assign row_re = re && ((raddr_wide >> TILE_AW) == row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
            .wen_in   (row_we),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[TILE_AW-1:0]),
            .waddr_in (waddr_wide[TILE_AW-1:0]),
            .wdata_in (wdata_padded[col*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end

    assign rdata = tile_rdata[read_row_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write, then read the old contents
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
