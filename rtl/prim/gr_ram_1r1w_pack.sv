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
    input  logic                              clk,
    input  logic                              rst,
    input  logic [      BANKS-1:0]            we,
    input  logic [         AW-1:0]            waddr,
    input  logic [      BANKS-1:0][WIDTH-1:0] wdata,
    input  logic [READ_COPIES-1:0]            re,
    input  logic [READ_COPIES-1:0][   AW-1:0] raddr,
    output logic [      BANKS-1:0][WIDTH-1:0] rdata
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

  // Read copies
  // A read comes as one copy or as one copy per cluster, and every copy
  // carries the same request.
  localparam int unsigned CLUSTERS = ram_pack_clusters(WIDTH, DEPTH, BANKS);

  if ((READ_COPIES != 1) && (READ_COPIES != CLUSTERS)) begin : g_bad_copies
    $error("gr_ram_1r1w_pack: %0d read copies for %0d clusters", READ_COPIES, CLUSTERS);
  end

  // Only a tree of one copy per cluster uses the copies after the first
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_copies;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_copies = ^{re, raddr};

  if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    // Latency split, as in gr_ram_1r1w
    localparam bit READ_CLUSTER = (READ_COPIES == 1) && (CLUSTERS > 1);
    localparam int unsigned SAMPLE_LAT = (RD_LAT < WR_LAT) ? RD_LAT : WR_LAT;
    localparam int unsigned OUT_STAGES = RD_LAT - SAMPLE_LAT;
    localparam int unsigned TREE_RD_LAT = READ_CLUSTER ? 3 : 2;
    localparam bit USE_TREE = (WR_LAT >= 3) && (SAMPLE_LAT >= TREE_RD_LAT);
    localparam int unsigned WR_STAGES = USE_TREE ? WR_LAT - 3 : WR_LAT - 1;
    localparam int unsigned RD_STAGES = USE_TREE ? SAMPLE_LAT - TREE_RD_LAT : SAMPLE_LAT - 1;
    localparam int unsigned PIPES = (USE_TREE && (READ_COPIES > 1)) ? READ_COPIES : 1;
    localparam int unsigned TILE_AW = $clog2(RF_TILE_D);
    localparam int unsigned COLS = (BANKS + PER_TILE - 1) / PER_TILE;
    localparam int unsigned ROWS = (DEPTH + RF_TILE_D - 1) / RF_TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned SLOTS = COLS * PER_TILE;

    logic [     BANKS-1:0]                array_we;
    logic [        AW-1:0]                array_waddr;
    logic [     BANKS-1:0][    WIDTH-1:0] array_wdata;
    logic [     PIPES-1:0]                array_re;
    logic [     PIPES-1:0][       AW-1:0] array_raddr;
    logic [     BANKS-1:0][    WIDTH-1:0] array_rdata;
    logic [      COLS-1:0][RF_TILE_W-1:0] tile_wdata;
    logic [      COLS-1:0][RF_TILE_W-1:0] tile_wmask;
    logic [      COLS-1:0]                col_we;
    logic [     SLOTS-1:0]                slot_we;
    logic [     SLOTS-1:0][    WIDTH-1:0] slot_wdata;
    logic [AW+TILE_AW-1:0]                waddr_wide;
    logic [     ROW_W-1:0]                write_row;
    logic [     BANKS-1:0]                last_we_in;

    // Register the writes on their way to the tiles
    if (WR_STAGES == 0) begin : g_wr_direct
      assign array_we    = we;
      assign array_waddr = waddr;
      assign array_wdata = wdata;
      assign last_we_in  = we;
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
      assign last_we_in  = (WR_STAGES > 1) ? we_q[WR_STAGES-2] : we;
    end

    // Register each read copy on its way to the tiles
    for (genvar copy = 0; copy < PIPES; copy++) begin : g_rd_copy
      if (RD_STAGES == 0) begin : g_rd_direct
        assign array_re[copy]    = re[copy];
        assign array_raddr[copy] = raddr[copy];
      end else begin : g_rd_stage
        logic [RD_STAGES-1:0]         re_q;
        logic [RD_STAGES-1:0][AW-1:0] raddr_q;

        always_ff @(posedge clk) begin
          if (rst) begin
            re_q <= '0;
          end else begin
            re_q <= RD_STAGES'({re_q, re[copy]});
          end
        end

        always_ff @(posedge clk) begin
          raddr_q[0] <= raddr[copy];
          for (int stage = 1; stage < RD_STAGES; stage++) begin
            raddr_q[stage] <= raddr_q[stage-1];
          end
        end

        assign array_re[copy]    = re_q[RD_STAGES-1];
        assign array_raddr[copy] = raddr_q[RD_STAGES-1];
      end
    end

    assign waddr_wide = (AW + TILE_AW)'(array_waddr);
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
      // Only a flat array copies the last enable stage per row
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_last_we;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_last_we = ^last_we_in;

      localparam int unsigned GROUP_ROWS = ram_group_rows(COLS, ROWS);
      localparam int unsigned TILE_GROUPS = ram_groups(COLS, ROWS);
      localparam bit TREE_REG = OUT_STAGES > 0;
      localparam int unsigned TAIL_STAGES = TREE_REG ? OUT_STAGES - 1 : 0;

      logic [TILE_GROUPS-1:0][     COLS-1:0][RF_TILE_W-1:0] group_rdata;
      logic [       COLS-1:0][RF_TILE_W-1:0]                tree_rdata;
      logic [      BANKS-1:0][    WIDTH-1:0]                tree_banks;

      for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_cluster
        localparam int unsigned FIRST_GROUP = cluster * RAM_CLUSTER_GROUPS;
        localparam int unsigned GROUPS_IN = (TILE_GROUPS - FIRST_GROUP < RAM_CLUSTER_GROUPS) ?
            TILE_GROUPS - FIRST_GROUP : RAM_CLUSTER_GROUPS;
        localparam int unsigned FIRST_ROW = FIRST_GROUP * GROUP_ROWS;
        localparam int unsigned COPY = (READ_COPIES > 1) ? cluster : 0;

        logic                                 write_here;
        logic                                 write_in;
        logic [        AW-1:0]                waddr_q;
        logic [      COLS-1:0][RF_TILE_W-1:0] wdata_q;
        logic [      COLS-1:0][RF_TILE_W-1:0] wmask_q;
        logic [AW+TILE_AW-1:0]                waddr_q_wide;
        logic                                 read_any;
        logic                                 read_here;
        logic [        AW-1:0]                read_addr;
        logic [AW+TILE_AW-1:0]                raddr_wide;

        // Load the cluster's write register only on its own writes
        // The attribute keeps the registers of the copies of a table apart.
        assign write_here = ram_row_in(32'(write_row), FIRST_ROW, GROUPS_IN * GROUP_ROWS, ROWS);
        assign write_in   = (|col_we) && write_here;

        (* keep *)
        always_ff @(posedge clk) begin
          if (write_in) begin
            waddr_q <= array_waddr;
            wdata_q <= tile_wdata;
            wmask_q <= tile_wmask;
          end
        end

        assign waddr_q_wide = (AW + TILE_AW)'(waddr_q);

        // Pass reads through a cluster register or take this cluster's copy
        if (READ_CLUSTER) begin : g_rd_cluster
          logic [AW+TILE_AW-1:0] raddr_in_wide;

          assign raddr_in_wide = (AW + TILE_AW)'(array_raddr[0]);
          assign read_any = array_re[0];
          assign read_here = array_re[0] && ram_row_in(
              32'(ROW_W'(raddr_in_wide >> TILE_AW)), FIRST_ROW, GROUPS_IN * GROUP_ROWS, ROWS
          );

          always_ff @(posedge clk) begin
            if (read_here) begin
              read_addr <= array_raddr[0];
            end
          end
        end else begin : g_rd_copy
          assign read_any  = array_re[COPY];
          assign read_here = array_re[COPY];
          assign read_addr = array_raddr[COPY];
        end

        assign raddr_wide = (AW + TILE_AW)'(read_addr);

        for (genvar local_group = 0; local_group < GROUPS_IN; local_group++) begin : g_group
          localparam int unsigned GROUP = FIRST_GROUP + local_group;
          localparam int unsigned FIRST = GROUP * GROUP_ROWS;
          localparam int unsigned SIZE = (GROUP == TILE_GROUPS - 1) ? ROWS - FIRST : GROUP_ROWS;
          localparam int unsigned SIZE_W = (SIZE > 1) ? $clog2(SIZE) : 1;

          logic [ ROW_W-1:0] read_row;
          logic [ ROW_W-1:0] group_write_row;
          logic [  COLS-1:0] write_flag;
          logic              read_any_flag;
          logic              read_in_flag;
          logic              read_hit;
          logic              read_miss;
          logic              write_in_group;
          logic [SIZE_W-1:0] read_group_row;
          logic [SIZE_W-1:0] write_group_row;

          // Register the group's own request flags from its cluster
          // The flags load alike in every group, and the attribute keeps them
          // apart, so that no flag drives more than one group. A read that
          // falls in another cluster still clears the row select here.
          (* keep *)
          always_ff @(posedge clk) begin
            if (rst) begin
              write_flag <= '0;
            end else begin
              write_flag <= col_we & {COLS{write_here}};
            end
          end

          if (READ_CLUSTER) begin : g_rd_flags
            (* keep *)
            always_ff @(posedge clk) begin
              if (rst) begin
                read_any_flag <= 1'b0;
                read_in_flag  <= 1'b0;
              end else begin
                read_any_flag <= read_any;
                read_in_flag  <= read_here;
              end
            end
          end else begin : g_rd_direct
            assign read_any_flag = read_any;
            assign read_in_flag  = read_here;
          end

          // Find the requests that fall in this group
          assign read_row        = ROW_W'(raddr_wide >> TILE_AW);
          assign group_write_row = ROW_W'(waddr_q_wide >> TILE_AW);
          assign read_hit        = read_in_flag && ram_row_in(32'(read_row), FIRST, SIZE, ROWS);
          assign read_miss       = read_any_flag && !read_hit;
          assign write_in_group  = ram_row_in(32'(group_write_row), FIRST, SIZE, ROWS);

          // Number the rows from the group's first row
          // Only the low bits of the difference are needed, so the subtraction
          // stays as narrow as the group.
          assign read_group_row  = read_row[SIZE_W-1:0] - SIZE_W'(FIRST);
          assign write_group_row = group_write_row[SIZE_W-1:0] - SIZE_W'(FIRST);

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
              .write     (write_flag & {COLS{write_in_group}}),
              .write_row (write_group_row),
              .write_addr(waddr_q_wide[TILE_AW-1:0]),
              .wdata     (wdata_q),
              .wmask     (wmask_q),
              .rdata     (group_rdata[GROUP])
          );
        end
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
      logic [      ROWS-1:0][COLS-1:0][RF_TILE_W-1:0] tile_rdata;
      logic [     ROW_W-1:0]                          read_row;
      logic [     ROW_W-1:0]                          read_row_q;
      logic [AW+TILE_AW-1:0]                          raddr_wide;

      assign raddr_wide = (AW + TILE_AW)'(array_raddr[0]);
      assign read_row   = ROW_W'(raddr_wide >> TILE_AW);

      // Remember which tile row answers
      always_ff @(posedge clk) begin
        if (array_re[0]) begin
          read_row_q <= read_row;
        end
      end

      // The rows build their own masks from their own enable copies
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_shared_we;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_shared_we = ^{tile_wmask, col_we, last_we_in};

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        logic                                 row_re;
        logic                                 row_write;
        logic [SLOTS-1:0]                     row_we;
        logic [ COLS-1:0]                     row_col_we;
        logic [ COLS-1:0][RF_TILE_W-1:0]      row_wmask;

        assign row_re    = array_re[0] && (read_row == ROW_W'(row));
        assign row_write = write_row == ROW_W'(row);

        // Give each tile row its own copy of the last bank enable stage
        // An enable is repeated over its bank's bits of the write mask, so a
        // shared register would reach WIDTH mask pins in every row. The
        // attribute keeps synthesis from merging the copies.
        if (WR_STAGES == 0) begin : g_we_shared
          assign row_we = slot_we;
        end else begin : g_we_copy
          logic [BANKS-1:0] row_we_q;

          (* keep *)
          always_ff @(posedge clk) begin
            if (rst) begin
              row_we_q <= '0;
            end else begin
              row_we_q <= last_we_in;
            end
          end

          assign row_we = SLOTS'(row_we_q);
        end

        for (genvar col = 0; col < COLS; col++) begin : g_col
          always_comb begin
            row_wmask[col] = '0;
            for (int slot = 0; slot < PER_TILE; slot++) begin
              row_wmask[col][slot*WIDTH+:WIDTH] = {WIDTH{row_we[col*PER_TILE+slot]}};
            end
          end

          assign row_col_we[col] = |row_we[col*PER_TILE+:PER_TILE];

          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(tile_rdata[row][col]),
              .wen_in   (row_write && row_col_we[col]),
              .ren_in   (row_re),
              .raddr_in (raddr_wide[TILE_AW-1:0]),
              .waddr_in (waddr_wide[TILE_AW-1:0]),
              .wdata_in (tile_wdata[col]),
              .wmask_in (row_wmask[col])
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
          array_rvalid <= array_re[0];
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
    // Flop arrays ignore the copies, and their cluster count can differ
    localparam int unsigned BANK_COPIES = (READ_COPIES == ram_1r1w_clusters(
        WIDTH, DEPTH
    )) ? READ_COPIES : 1;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      gr_ram_1r1w #(
          .WIDTH      (WIDTH),
          .DEPTH      (DEPTH),
          .AW         (AW),
          .WR_LAT     (WR_LAT),
          .READ_COPIES(BANK_COPIES),
          .RD_LAT     (RD_LAT)
      ) u_ram (
          .clk  (clk),
          .rst  (rst),
          .we   (we[bank]),
          .waddr(waddr),
          .wdata(wdata[bank]),
          .re   (re[BANK_COPIES-1:0]),
          .raddr(raddr[BANK_COPIES-1:0]),
          .rdata(rdata[bank])
      );
    end
  end

endmodule
