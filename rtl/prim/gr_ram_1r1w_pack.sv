// Packed one-read one-write RAM banks

module gr_ram_1r1w_pack #(
    parameter int unsigned WIDTH = 26,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BANKS = 2,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                        clk,
    input  logic [BANKS-1:0]            we,
    input  logic [   AW-1:0]            waddr,
    input  logic [BANKS-1:0][WIDTH-1:0] wdata,
    input  logic                        re,
    input  logic [   AW-1:0]            raddr,
    output logic [BANKS-1:0][WIDTH-1:0] rdata
);

`ifdef GR_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned TILE_W = 64;
  localparam int unsigned PER_TILE = TILE_W / WIDTH;
  localparam bit USE_MACRO = (WIDTH * DEPTH > MACRO_MIN_BITS) && (PER_TILE >= 2);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    localparam int unsigned TILE_D = 128;
    localparam int unsigned TILE_AW = 7;
    localparam int unsigned COLS = (BANKS + PER_TILE - 1) / PER_TILE;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned SLOTS = COLS * PER_TILE;

    logic [ROWS-1:0][COLS-1:0][TILE_W-1:0] tile_rdata;
    logic [COLS-1:0][TILE_W-1:0] tile_wdata;
    logic [COLS-1:0][TILE_W-1:0] tile_wmask;
    logic [COLS-1:0] col_we;
    logic [SLOTS-1:0] slot_we;
    logic [SLOTS-1:0][WIDTH-1:0] slot_wdata;
    logic [AW+TILE_AW-1:0] raddr_wide;
    logic [AW+TILE_AW-1:0] waddr_wide;
    logic [ROW_W-1:0] read_row_q;

    assign raddr_wide = (AW + TILE_AW)'(raddr);
    assign waddr_wide = (AW + TILE_AW)'(waddr);
    assign slot_we    = SLOTS'(we);
    assign slot_wdata = (SLOTS * WIDTH)'(wdata);

    // Place each bank in its slice of a tile word
    // The write mask keeps the other banks of the word, so each bank writes
    // alone even though the banks share one tile row.
    for (genvar col = 0; col < COLS; col++) begin : g_pack
      always_comb begin
        tile_wdata[col] = '0;
        tile_wmask[col] = '0;
        for (int slot = 0; slot < PER_TILE; slot++) begin
          tile_wdata[col][slot*WIDTH+:WIDTH] = slot_wdata[col*PER_TILE+slot];
          tile_wmask[col][slot*WIDTH+:WIDTH] = {WIDTH{slot_we[col*PER_TILE+slot]}};
        end
      end

      assign col_we[col] = |slot_we[col*PER_TILE+:PER_TILE];
    end

    // Remember which tile row answers
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= ROW_W'(raddr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_write;

      assign row_re    = re && ((raddr_wide >> TILE_AW) == row);
      assign row_write = (waddr_wide >> TILE_AW) == row;

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_rdata[row][col]),
            .wen_in   (row_write && col_we[col]),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[TILE_AW-1:0]),
            .waddr_in (waddr_wide[TILE_AW-1:0]),
            .wdata_in (tile_wdata[col]),
            .wmask_in (tile_wmask[col])
        );
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_unpack
      assign rdata[bank] =
          tile_rdata[read_row_q][bank/PER_TILE][(bank%PER_TILE)*WIDTH+:WIDTH];
    end
`endif
  end else begin : g_banks
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      gr_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .AW   (AW)
      ) u_ram (
          .clk  (clk),
          .we   (we[bank]),
          .waddr(waddr),
          .wdata(wdata[bank]),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata[bank])
      );
    end
  end

endmodule
