// Single-port RAM wrapper

module gr_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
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
    localparam int unsigned TILE_W = 39;
    localparam int unsigned TILE_D = 2048;
    localparam int unsigned TILE_AW = 11;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
    logic [COLS*TILE_W-1:0] wdata_padded;
    logic [AW+TILE_AW-1:0] addr_wide;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_padded = (COLS * TILE_W)'(wdata);
    assign addr_wide = (AW + TILE_AW)'(addr);

    // Remember which tile row answers
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= ROW_W'(addr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && ((addr_wide >> TILE_AW) == row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_tile (
            .rd_out (tile_rdata[row][col*TILE_W+:TILE_W]),
            .addr_in(addr_wide[TILE_AW-1:0]),
            .we_in  (we),
            .wd_in  (wdata_padded[col*TILE_W+:TILE_W]),
            .clk    (clk),
            .ce_in  (row_en)
        );
      end
    end

    assign rdata = tile_rdata[read_row_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write, one per cycle
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
