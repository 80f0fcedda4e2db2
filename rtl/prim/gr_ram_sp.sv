// Single-port RAM wrapper

module gr_ram_sp
  import gr_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned WR_LAT = ram_sp_lat(WIDTH, DEPTH),
    parameter int unsigned RD_LAT = WR_LAT
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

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

  // The cluster and group registers of a tree take the place of input stages
  localparam bit USE_TREE = USE_MACRO && (WR_LAT >= 3);
  localparam int unsigned IN_STAGES = USE_TREE ? WR_LAT - 3 : WR_LAT - 1;
  localparam int unsigned OUT_STAGES = RD_LAT - WR_LAT;

  // Reads and writes share one request pipe
  if (RD_LAT < WR_LAT) begin : g_bad_latency
    $error("gr_ram_sp: read latency %0d is below the write latency %0d", RD_LAT, WR_LAT);
  end

  logic             array_en;
  logic             array_we;
  logic [   AW-1:0] array_addr;
  logic [WIDTH-1:0] array_wdata;
  logic [WIDTH-1:0] array_rdata;

  // Register the inputs on their way to the array
  if (IN_STAGES == 0) begin : g_in_direct
    assign array_en    = en;
    assign array_we    = we;
    assign array_addr  = addr;
    assign array_wdata = wdata;
  end else begin : g_in_stage
    logic [IN_STAGES-1:0]            en_q;
    logic [IN_STAGES-1:0]            we_q;
    logic [IN_STAGES-1:0][   AW-1:0] addr_q;
    logic [IN_STAGES-1:0][WIDTH-1:0] wdata_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        en_q <= '0;
        we_q <= '0;
      end else begin
        en_q[0] <= en;
        we_q[0] <= we;
        for (int stage = 1; stage < IN_STAGES; stage++) begin
          en_q[stage] <= en_q[stage-1];
          we_q[stage] <= we_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      addr_q[0]  <= addr;
      wdata_q[0] <= wdata;
      for (int stage = 1; stage < IN_STAGES; stage++) begin
        addr_q[stage]  <= addr_q[stage-1];
        wdata_q[stage] <= wdata_q[stage-1];
      end
    end

    assign array_en    = en_q[IN_STAGES-1];
    assign array_we    = we_q[IN_STAGES-1];
    assign array_addr  = addr_q[IN_STAGES-1];
    assign array_wdata = wdata_q[IN_STAGES-1];
  end

  if (USE_TREE) begin : g_tree
`ifdef GR_ASAP7_MACROS
    localparam int unsigned TILE_AW = $clog2(SP_TILE_D);
    localparam int unsigned COLS = ceil_div(WIDTH, SP_TILE_W);
    localparam int unsigned ROWS = ceil_div(DEPTH, SP_TILE_D);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned GROUP_ROWS = ram_group_rows(COLS, ROWS);
    localparam int unsigned TILE_GROUPS = ram_groups(COLS, ROWS);
    localparam int unsigned CLUSTERS = ram_clusters(COLS, ROWS);
    localparam int unsigned DATA_W = COLS * SP_TILE_W;
    localparam bit TREE_REG = OUT_STAGES > 0;
    localparam int unsigned TAIL_STAGES = TREE_REG ? OUT_STAGES - 1 : 0;

    logic                               array_read;
    logic [ AW+TILE_AW-1:0]             addr_wide;
    logic [      ROW_W-1:0]             access_row;
    logic [TILE_GROUPS-1:0][DATA_W-1:0] group_rdata;
    // The padding bits of the last tile column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     DATA_W-1:0]             tree_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign array_read = array_en && !array_we;
    assign addr_wide  = (AW + TILE_AW)'(array_addr);
    assign access_row = ROW_W'(addr_wide >> TILE_AW);

    for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_cluster
      localparam int unsigned FIRST_GROUP = cluster * RAM_CLUSTER_GROUPS;
      localparam int unsigned GROUPS_IN = (TILE_GROUPS - FIRST_GROUP < RAM_CLUSTER_GROUPS) ?
          TILE_GROUPS - FIRST_GROUP : RAM_CLUSTER_GROUPS;
      localparam int unsigned FIRST_ROW = FIRST_GROUP * GROUP_ROWS;

      logic                  access_here;
      logic [        AW-1:0] addr_q;
      logic [     WIDTH-1:0] wdata_q;
      logic [AW+TILE_AW-1:0] addr_q_wide;

      // Load the cluster's address on its own accesses and its data on its own writes
      // The attribute keeps the registers of the copies of a table apart.
      assign access_here = ram_row_in(32'(access_row), FIRST_ROW, GROUPS_IN * GROUP_ROWS, ROWS);

      (* keep *)
      always_ff @(posedge clk) begin
        if (array_en && access_here) begin
          addr_q <= array_addr;
        end
        if (array_en && array_we && access_here) begin
          wdata_q <= array_wdata;
        end
      end

      assign addr_q_wide = (AW + TILE_AW)'(addr_q);

      for (genvar local_group = 0; local_group < GROUPS_IN; local_group++) begin : g_group
        localparam int unsigned GROUP = FIRST_GROUP + local_group;
        localparam int unsigned FIRST = GROUP * GROUP_ROWS;
        localparam int unsigned SIZE = (GROUP == TILE_GROUPS - 1) ? ROWS - FIRST : GROUP_ROWS;
        localparam int unsigned SIZE_W = (SIZE > 1) ? $clog2(SIZE) : 1;

        logic [ ROW_W-1:0] cluster_row;
        logic              read_any_flag;
        logic              read_in_flag;
        logic              write_in_flag;
        logic              access_in;
        logic              read_hit;
        logic              read_miss;
        logic              write_hit;
        logic [SIZE_W-1:0] group_row;

        // Register the group's own request flags from its cluster
        // The flags load alike in every group, and the attribute keeps them
        // apart, so that no flag drives more than one group. A read that
        // falls in another cluster still clears the row select here.
        (* keep *)
        always_ff @(posedge clk) begin
          if (rst) begin
            read_any_flag <= 1'b0;
            read_in_flag  <= 1'b0;
            write_in_flag <= 1'b0;
          end else begin
            read_any_flag <= array_read;
            read_in_flag  <= array_read && access_here;
            write_in_flag <= array_en && array_we && access_here;
          end
        end

        // Find the accesses that fall in this group
        assign cluster_row = ROW_W'(addr_q_wide >> TILE_AW);
        assign access_in   = ram_row_in(32'(cluster_row), FIRST, SIZE, ROWS);
        assign read_hit    = read_in_flag && access_in;
        assign read_miss   = read_any_flag && !read_hit;
        assign write_hit   = write_in_flag && access_in;

        // Number the rows from the group's first row
        // Only the low bits of the difference are needed, so the subtraction
        // stays as narrow as the group.
        assign group_row = cluster_row[SIZE_W-1:0] - SIZE_W'(FIRST);

        gr_ram_sp_group #(
            .ROWS   (SIZE),
            .COLS   (COLS),
            .OUT_REG(TREE_REG)
        ) u_group (
            .clk      (clk),
            .rst      (rst),
            .read_hit (read_hit),
            .read_miss(read_miss),
            .write_hit(write_hit),
            .row      (group_row),
            .addr     (addr_q_wide[TILE_AW-1:0]),
            .wdata    (DATA_W'(wdata_q)),
            .rdata    (group_rdata[GROUP])
        );
      end
    end

    // Merge the groups
    gr_ram_or_tree #(
        .WIDTH (DATA_W),
        .INPUTS(TILE_GROUPS)
    ) u_groups (
        .in_data (group_rdata),
        .out_data(tree_rdata)
    );

    // Register the read data after the tree
    if (TAIL_STAGES == 0) begin : g_tail_direct
      assign array_rdata = tree_rdata[WIDTH-1:0];
    end else begin : g_tail_stage
      logic [TAIL_STAGES-1:0][WIDTH-1:0] tail_q;

      always_ff @(posedge clk) begin
        tail_q[0] <= tree_rdata[WIDTH-1:0];
        for (int stage = 1; stage < TAIL_STAGES; stage++) begin
          tail_q[stage] <= tail_q[stage-1];
        end
      end

      assign array_rdata = tail_q[TAIL_STAGES-1];
    end
`endif
  end else if (USE_MACRO) begin : g_macro
`ifdef GR_ASAP7_MACROS
    localparam int unsigned TILE_AW = 11;
    localparam int unsigned COLS = (WIDTH + SP_TILE_W - 1) / SP_TILE_W;
    localparam int unsigned ROWS = (DEPTH + SP_TILE_D - 1) / SP_TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*SP_TILE_W-1:0] tile_rdata;
    logic [COLS*SP_TILE_W-1:0] wdata_padded;
    logic [AW+TILE_AW-1:0] addr_wide;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_padded = (COLS * SP_TILE_W)'(array_wdata);
    assign addr_wide = (AW + TILE_AW)'(array_addr);

    // Remember which tile row answers
    always_ff @(posedge clk) begin
      if (array_en && !array_we) begin
        read_row_q <= ROW_W'(addr_wide >> TILE_AW);
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = array_en && ((addr_wide >> TILE_AW) == row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_tile (
            .rd_out (tile_rdata[row][col*SP_TILE_W+:SP_TILE_W]),
            .addr_in(addr_wide[TILE_AW-1:0]),
            .we_in  (array_we),
            .wd_in  (wdata_padded[col*SP_TILE_W+:SP_TILE_W]),
            .clk    (clk),
            .ce_in  (row_en)
        );
      end
    end

    assign array_rdata = tile_rdata[read_row_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write, one per cycle
    always_ff @(posedge clk) begin
      if (array_en && array_we) begin
        mem[array_addr] <= array_wdata;
      end
      if (array_en && !array_we) begin
        array_rdata <= mem[array_addr];
      end
    end
  end

  // Register the read data after a flat array
  if ((OUT_STAGES == 0) || USE_TREE) begin : g_out_direct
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
        array_rvalid <= array_en && !array_we;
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
