// Packed one-read one-write RAM banks

module gr_ram_1r1w_pack
  import gr_pkg::*;
#(
    parameter int unsigned WIDTH = 26,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BANKS = 2,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned WR_LAT = ram_pack_lat(WIDTH, DEPTH, BANKS),
    parameter int unsigned RD_LAT = WR_LAT
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic [BANKS-1:0]            we,
    input  logic [   AW-1:0]            waddr,
    input  logic [BANKS-1:0][WIDTH-1:0] wdata,
    input  logic                        re,
    input  logic [   AW-1:0]            raddr,
    output logic [BANKS-1:0][WIDTH-1:0] rdata
);

  // Reset clears only the enables of stage registers, where there are any
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rst;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rst = rst;

`ifdef GR_ASAP7_MACROS
  localparam int unsigned PER_TILE = RF_TILE_W / WIDTH;
  localparam bit USE_MACRO = (WIDTH * DEPTH > RAM_MACRO_BITS) && (PER_TILE >= 2);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    localparam int unsigned IN_STAGES = WR_LAT - 1;
    localparam int unsigned OUT_STAGES = RD_LAT - WR_LAT;
    localparam int unsigned TILE_AW = 7;
    localparam int unsigned COLS = (BANKS + PER_TILE - 1) / PER_TILE;
    localparam int unsigned ROWS = (DEPTH + RF_TILE_D - 1) / RF_TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned SLOTS = COLS * PER_TILE;

    logic [BANKS-1:0]                  array_we;
    logic [AW-1:0]                     array_waddr;
    logic [BANKS-1:0][WIDTH-1:0]       array_wdata;
    logic                              array_re;
    logic [AW-1:0]                     array_raddr;
    logic [BANKS-1:0][WIDTH-1:0]       array_rdata;
    logic [ROWS-1:0][COLS-1:0][RF_TILE_W-1:0] tile_rdata;
    logic [COLS-1:0][RF_TILE_W-1:0]    tile_wdata;
    logic [COLS-1:0][RF_TILE_W-1:0]    tile_wmask;
    logic [COLS-1:0]                   col_we;
    logic [SLOTS-1:0]                  slot_we;
    logic [SLOTS-1:0][WIDTH-1:0]       slot_wdata;
    logic [AW+TILE_AW-1:0]             raddr_wide;
    logic [AW+TILE_AW-1:0]             waddr_wide;
    logic [ROW_W-1:0]                  read_row_q;

    // Register the inputs on their way to the tiles
    if (IN_STAGES == 0) begin : g_in_direct
      assign array_we    = we;
      assign array_waddr = waddr;
      assign array_wdata = wdata;
      assign array_re    = re;
      assign array_raddr = raddr;
    end else begin : g_in_stage
      logic [IN_STAGES-1:0][BANKS-1:0]            we_q;
      logic [IN_STAGES-1:0]                       re_q;
      logic [IN_STAGES-1:0][   AW-1:0]            waddr_q;
      logic [IN_STAGES-1:0][BANKS-1:0][WIDTH-1:0] wdata_q;
      logic [IN_STAGES-1:0][   AW-1:0]            raddr_q;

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

    assign raddr_wide = (AW + TILE_AW)'(array_raddr);
    assign waddr_wide = (AW + TILE_AW)'(array_waddr);
    assign slot_we    = SLOTS'(array_we);
    assign slot_wdata = (SLOTS * WIDTH)'(array_wdata);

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
      if (array_re) begin
        read_row_q <= ROW_W'(raddr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_write;

      assign row_re    = array_re && ((raddr_wide >> TILE_AW) == row);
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
      assign array_rdata[bank] =
          tile_rdata[read_row_q][bank/PER_TILE][(bank%PER_TILE)*WIDTH+:WIDTH];
    end

    // Register the read data inside the tree
    if (OUT_STAGES == 0) begin : g_out_direct
      assign rdata = array_rdata;
    end else begin : g_out_stage
      logic                                        array_rvalid;
      // The last stage's flag has no stage after it
      /* verilator lint_off UNUSEDSIGNAL */
      logic [OUT_STAGES-1:0]                       valid_q;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [OUT_STAGES-1:0][BANKS-1:0][WIDTH-1:0] data_q;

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
`endif
  end else begin : g_banks
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      gr_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .AW    (AW),
          .WR_LAT(WR_LAT),
          .RD_LAT(RD_LAT)
      ) u_ram (
          .clk  (clk),
          .rst  (rst),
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
