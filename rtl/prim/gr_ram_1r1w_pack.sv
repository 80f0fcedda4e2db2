// Packed one-read one-write RAM banks

module gr_ram_1r1w_pack
  import gr_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 26,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BANKS = 2,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned WR_LAT = ram_pack_lat(WIDTH, DEPTH, BANKS),
    parameter int unsigned READ_COPIES = 1,
    parameter int unsigned RD_LAT = ram_pack_rd_lat(WIDTH, DEPTH, BANKS, READ_COPIES)
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic [BANKS-1:0]            we,
    input  logic [   AW-1:0]            waddr,
    input  logic [BANKS-1:0][WIDTH-1:0] wdata,
    input  logic [READ_COPIES-1:0]         re,
    input  logic [READ_COPIES-1:0][AW-1:0] raddr,
    output logic [BANKS-1:0][WIDTH-1:0] rdata
);

  // Reset clears only the enables of stage registers, where there are any
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rst;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rst = rst;

  // Read copies
  // Every copy carries the same request. Until the cluster level exists the
  // first copy serves every group.
  logic          read_en;
  logic [AW-1:0] read_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          unused_copies;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_en       = re[0];
  assign read_addr     = raddr[0];
  assign unused_copies = ^{re, raddr, read_en, read_addr};

`ifdef GR_ASAP7_MACROS
  localparam int unsigned PER_TILE = RF_TILE_W / WIDTH;
  localparam bit USE_MACRO = (WIDTH * DEPTH > RAM_MACRO_BITS) && (PER_TILE >= 2);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    // Latency split, as in gr_ram_1r1w
    localparam int unsigned SAMPLE_LAT = (RD_LAT < WR_LAT) ? RD_LAT : WR_LAT;
    localparam int unsigned OUT_STAGES = RD_LAT - SAMPLE_LAT;
    localparam bit USE_TREE = (WR_LAT >= 3) && (SAMPLE_LAT >= 2);
    localparam int unsigned WR_STAGES = USE_TREE ? WR_LAT - 2 : WR_LAT - 1;
    localparam int unsigned RD_STAGES = USE_TREE ? SAMPLE_LAT - 2 : SAMPLE_LAT - 1;
    localparam int unsigned TILE_AW = $clog2(RF_TILE_D);
    localparam int unsigned COLS = (BANKS + PER_TILE - 1) / PER_TILE;
    localparam int unsigned ROWS = (DEPTH + RF_TILE_D - 1) / RF_TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned SLOTS = COLS * PER_TILE;

    logic [     BANKS-1:0]                array_we;
    logic [        AW-1:0]                array_waddr;
    logic [     BANKS-1:0][    WIDTH-1:0] array_wdata;
    logic                                 array_re;
    logic [        AW-1:0]                array_raddr;
    logic [     BANKS-1:0][    WIDTH-1:0] array_rdata;
    logic [      COLS-1:0][RF_TILE_W-1:0] tile_wdata;
    logic [      COLS-1:0][RF_TILE_W-1:0] tile_wmask;
    logic [      COLS-1:0]                col_we;
    logic [     SLOTS-1:0]                slot_we;
    logic [     SLOTS-1:0][    WIDTH-1:0] slot_wdata;
    logic [AW+TILE_AW-1:0]                raddr_wide;
    logic [AW+TILE_AW-1:0]                waddr_wide;
    logic [     ROW_W-1:0]                read_row;
    logic [     ROW_W-1:0]                write_row;

    // Register the writes on their way to the tiles
    if (WR_STAGES == 0) begin : g_wr_direct
      assign array_we    = we;
      assign array_waddr = waddr;
      assign array_wdata = wdata;
    end else begin : g_wr_stage
      logic [WR_STAGES-1:0][BANKS-1:0]            we_q;
      logic [WR_STAGES-1:0][   AW-1:0]            waddr_q;
      logic [WR_STAGES-1:0][BANKS-1:0][WIDTH-1:0] wdata_q;

      always_ff @(posedge clk) begin
        if (rst) begin
          we_q <= '0;
        end else begin
          we_q[0] <= we;
          for (int stage = 1; stage < WR_STAGES; stage++) begin
            we_q[stage] <= we_q[stage-1];
          end
        end
      end

      always_ff @(posedge clk) begin
        waddr_q[0] <= waddr;
        wdata_q[0] <= wdata;
        for (int stage = 1; stage < WR_STAGES; stage++) begin
          waddr_q[stage] <= waddr_q[stage-1];
          wdata_q[stage] <= wdata_q[stage-1];
        end
      end

      assign array_we    = we_q[WR_STAGES-1];
      assign array_waddr = waddr_q[WR_STAGES-1];
      assign array_wdata = wdata_q[WR_STAGES-1];
    end

    // Register the reads on their way to the tiles
    if (RD_STAGES == 0) begin : g_rd_direct
      assign array_re    = read_en;
      assign array_raddr = read_addr;
    end else begin : g_rd_stage
      logic [RD_STAGES-1:0]         re_q;
      logic [RD_STAGES-1:0][AW-1:0] raddr_q;

      always_ff @(posedge clk) begin
        if (rst) begin
          re_q <= '0;
        end else begin
          re_q <= RD_STAGES'({re_q, read_en});
        end
      end

      always_ff @(posedge clk) begin
        raddr_q[0] <= read_addr;
        for (int stage = 1; stage < RD_STAGES; stage++) begin
          raddr_q[stage] <= raddr_q[stage-1];
        end
      end

      assign array_re    = re_q[RD_STAGES-1];
      assign array_raddr = raddr_q[RD_STAGES-1];
    end

    assign raddr_wide = (AW + TILE_AW)'(array_raddr);
    assign waddr_wide = (AW + TILE_AW)'(array_waddr);
    assign read_row   = ROW_W'(raddr_wide >> TILE_AW);
    assign write_row  = ROW_W'(waddr_wide >> TILE_AW);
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

    if (USE_TREE) begin : g_tree
      localparam int unsigned GROUP_ROWS = ram_group_rows(COLS, ROWS);
      localparam int unsigned TILE_GROUPS = ram_groups(COLS, ROWS);
      localparam bit TREE_REG = OUT_STAGES > 0;
      localparam int unsigned TAIL_STAGES = TREE_REG ? OUT_STAGES - 1 : 0;

      logic [TILE_GROUPS-1:0][     COLS-1:0][RF_TILE_W-1:0] group_rdata;
      logic [       COLS-1:0][RF_TILE_W-1:0]                tree_rdata;
      logic [      BANKS-1:0][    WIDTH-1:0]                tree_banks;

      for (genvar group = 0; group < TILE_GROUPS; group++) begin : g_group
        localparam int unsigned FIRST = group * GROUP_ROWS;
        localparam int unsigned SIZE = (group == TILE_GROUPS - 1) ? ROWS - FIRST : GROUP_ROWS;
        localparam int unsigned SIZE_W = (SIZE > 1) ? $clog2(SIZE) : 1;

        logic              read_in;
        logic              write_in;
        logic              read_hit;
        logic              read_miss;
        logic [  COLS-1:0] write_hit;
        logic [SIZE_W-1:0] read_group_row;
        logic [SIZE_W-1:0] write_group_row;

        // Find the requests that fall in this group
        if (TILE_GROUPS == 1) begin : g_only
          assign read_in  = 1'b1;
          assign write_in = 1'b1;
        end else if (group == 0) begin : g_first
          assign read_in  = read_row < ROW_W'(SIZE);
          assign write_in = write_row < ROW_W'(SIZE);
        end else if (group == TILE_GROUPS - 1) begin : g_last
          assign read_in  = read_row >= ROW_W'(FIRST);
          assign write_in = write_row >= ROW_W'(FIRST);
        end else begin : g_middle
          assign read_in  = (read_row >= ROW_W'(FIRST)) && (read_row < ROW_W'(FIRST + SIZE));
          assign write_in = (write_row >= ROW_W'(FIRST)) && (write_row < ROW_W'(FIRST + SIZE));
        end

        // Number the rows from the group's first row
        // Only the low bits of the difference are needed, so the subtraction
        // stays as narrow as the group.
        assign read_group_row  = read_row[SIZE_W-1:0] - SIZE_W'(FIRST);
        assign write_group_row = write_row[SIZE_W-1:0] - SIZE_W'(FIRST);
        assign read_hit        = array_re && read_in;
        assign read_miss       = array_re && !read_in;
        assign write_hit       = col_we & {COLS{write_in}};

        gr_ram_rf_group #(
            .ROWS   (SIZE),
            .COLS   (COLS),
            .MASKED (1'b1),
            .OUT_REG(TREE_REG)
        ) u_group (
            .clk       (clk),
            .rst       (rst),
            .read_hit  (read_hit),
            .read_miss (read_miss),
            .read_row  (read_group_row),
            .read_addr (raddr_wide[TILE_AW-1:0]),
            .write     (write_hit),
            .write_row (write_group_row),
            .write_addr(waddr_wide[TILE_AW-1:0]),
            .wdata     (tile_wdata),
            .wmask     (tile_wmask),
            .rdata     (group_rdata[group])
        );
      end

      // Merge the groups
      gr_ram_or_tree #(
          .WIDTH (COLS * RF_TILE_W),
          .INPUTS(TILE_GROUPS)
      ) u_groups (
          .in_data (group_rdata),
          .out_data(tree_rdata)
      );

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_unpack
        assign tree_banks[bank] = tree_rdata[bank/PER_TILE][(bank%PER_TILE)*WIDTH+:WIDTH];
      end

      // Register the read data after the tree
      if (TAIL_STAGES == 0) begin : g_tail_direct
        assign array_rdata = tree_banks;
      end else begin : g_tail_stage
        logic [TAIL_STAGES-1:0][BANKS-1:0][WIDTH-1:0] tail_q;

        always_ff @(posedge clk) begin
          tail_q[0] <= tree_banks;
          for (int stage = 1; stage < TAIL_STAGES; stage++) begin
            tail_q[stage] <= tail_q[stage-1];
          end
        end

        assign array_rdata = tail_q[TAIL_STAGES-1];
      end
    end else begin : g_flat
      logic [ ROWS-1:0][COLS-1:0][RF_TILE_W-1:0] tile_rdata;
      logic [ROW_W-1:0]                          read_row_q;

      // Remember which tile row answers
      always_ff @(posedge clk) begin
        if (array_re) begin
          read_row_q <= read_row;
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        logic row_re;
        logic row_write;

        assign row_re    = array_re && (read_row == ROW_W'(row));
        assign row_write = write_row == ROW_W'(row);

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
    end

    // Register the read data after a flat array
    if ((OUT_STAGES == 0) || USE_TREE) begin : g_out_direct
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
          .WIDTH      (WIDTH),
          .DEPTH      (DEPTH),
          .AW         (AW),
          .WR_LAT     (WR_LAT),
          .READ_COPIES(READ_COPIES),
          .RD_LAT     (RD_LAT)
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
