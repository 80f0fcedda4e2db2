// RAM tile tree against a flat array

module gr_ram_tree_harness
  import gr_ram_pkg::*;
#(
    parameter  bit          PACKED      = 1'b0,
    parameter  bit          SINGLE      = 1'b0,
    parameter  int unsigned WIDTH       = 16,
    parameter  int unsigned DEPTH       = 512,
    parameter  int unsigned BANKS       = 1,
    parameter  bit          PER_CLUSTER = 1'b0,
    parameter  bit          LARGER      = 1'b0,
    localparam int unsigned AW          = $clog2(DEPTH)
) (
    input logic                        clk,
    input logic                        rst,
    input logic [BANKS-1:0]            we,
    input logic [   AW-1:0]            waddr,
    input logic [BANKS-1:0][WIDTH-1:0] wdata,
    input logic                        re,
    input logic [   AW-1:0]            raddr,
    input logic [   AW-1:0]            watch_in
);

  // Tree shape and latencies
  localparam int unsigned TILE_AW = SINGLE ? $clog2(SP_TILE_D) : $clog2(RF_TILE_D);
  localparam int unsigned COLS = SINGLE ? ram_sp_cols(WIDTH, DEPTH) :
      PACKED ? ram_pack_cols(WIDTH, DEPTH, BANKS) : ram_1r1w_cols(WIDTH, DEPTH);
  localparam int unsigned ROWS = SINGLE ? ram_sp_rows(WIDTH, DEPTH) : ram_1r1w_rows(WIDTH, DEPTH);
  localparam int unsigned GROUPS = ram_groups(COLS, ROWS);
  localparam int unsigned CLUSTERS = ram_clusters(COLS, ROWS);
  localparam int unsigned COPIES = PER_CLUSTER ? CLUSTERS : 1;
  localparam int unsigned NATURAL_WR = SINGLE ? ram_sp_lat(WIDTH, DEPTH) :
      PACKED ? ram_pack_lat(WIDTH, DEPTH, BANKS) : ram_1r1w_lat(WIDTH, DEPTH);
  localparam int unsigned NATURAL_RD = SINGLE ? NATURAL_WR :
      PACKED ? ram_pack_rd_lat(WIDTH, DEPTH, BANKS, COPIES) : ram_1r1w_rd_lat(WIDTH, DEPTH, COPIES);
  localparam int unsigned WR_LAT = LARGER ? NATURAL_WR + 1 : NATURAL_WR;
  localparam int unsigned RD_LAT = LARGER ? NATURAL_WR + 3 : NATURAL_RD;
  localparam int unsigned SAMPLE_LAT = (RD_LAT < WR_LAT) ? RD_LAT : WR_LAT;
  localparam int unsigned DATA_STAGES = RD_LAT - SAMPLE_LAT + 1;

  localparam bit SHAPE_OK = (CLUSTERS == 2) && (GROUPS == 4) && (COLS == 1) && (ROWS == 4) &&
      (PACKED || (BANKS == 1)) && !(SINGLE && (PACKED || PER_CLUSTER));

  // Refuse a shape other than two clusters of two one-tile groups
  if (!SHAPE_OK) begin : g_bad_shape
    $error("gr_ram_tree_harness: %0d groups in %0d clusters, two clusters of two groups needed", GROUPS,
           CLUSTERS);
  end

  logic                                    started = 1'b0;
  logic [      AW-1:0]                     watch;
  logic [  COPIES-1:0]                     copy_re;
  logic [  COPIES-1:0][   AW-1:0]          copy_raddr;
  logic [   BANKS-1:0][WIDTH-1:0]          rdata;

  logic [   BANKS-1:0]                     write_hit  [     WR_LAT];
  logic [   BANKS-1:0][WIDTH-1:0]          write_data [     WR_LAT];
  logic                                    read_hit   [ SAMPLE_LAT];
  logic                                    read_any   [ SAMPLE_LAT];
  logic                                    data_due   [DATA_STAGES];
  logic                                    data_any   [DATA_STAGES];
  logic [   BANKS-1:0]                     data_known [DATA_STAGES];
  logic [   BANKS-1:0][WIDTH-1:0]          data_word  [DATA_STAGES];
  logic [   BANKS-1:0]                     word_known = '0;
  logic [   BANKS-1:0][WIDTH-1:0]          word;
  logic [   BANKS-1:0]                     shown_valid;
  logic [   BANKS-1:0][WIDTH-1:0]          shown_word;
  logic [   BANKS-1:0]                     held_valid;
  logic [   BANKS-1:0][WIDTH-1:0]          held_word;
  logic [         3:0][BANKS-1:0][WIDTH-1:0] tile_words;
  logic [   BANKS-1:0][WIDTH-1:0]          tile_word;

  assign copy_re    = {COPIES{re}};
  assign copy_raddr = {COPIES{raddr}};

  if (SINGLE) begin : g_sp
    gr_ram_sp #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .WR_LAT(WR_LAT),
        .RD_LAT(RD_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .en   (re || we[0]),
        .we   (we[0]),
        .addr (we[0] ? waddr : raddr),
        .wdata(wdata[0]),
        .rdata(rdata[0])
    );

    // Keep one request a cycle on the single port
    always_comb begin
      assume (!(re && we[0]));
    end
  end else if (PACKED) begin : g_pack
    gr_ram_1r1w_pack #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .BANKS      (BANKS),
        .WR_LAT     (WR_LAT),
        .READ_COPIES(COPIES),
        .RD_LAT     (RD_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (copy_re),
        .raddr(copy_raddr),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    gr_ram_1r1w #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .WR_LAT     (WR_LAT),
        .READ_COPIES(COPIES),
        .RD_LAT     (RD_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .we   (we[0]),
        .waddr(waddr),
        .wdata(wdata[0]),
        .re   (copy_re),
        .raddr(copy_raddr),
        .rdata(rdata[0])
    );
  end

  // Start in reset, with no request in the reset cycle
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
    if (rst) begin
      assume (we == '0);
      assume (!re);
    end
  end

  // Hold the watched address from an arbitrary start
  always_ff @(posedge clk) begin
    watch <= watch_in;
  end

  always_comb begin
    if (started) begin
      assume (watch_in == watch);
    end
  end

  // Land watched writes after the write latency
  assign write_hit[0]  = (waddr == watch) ? we : '0;
  assign write_data[0] = wdata;

  always_ff @(posedge clk) begin
    for (int stage = 1; stage < WR_LAT; stage++) begin
      write_hit[stage]  <= rst ? '0 : write_hit[stage-1];
      write_data[stage] <= write_data[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (rst) begin
        word_known[bank] <= 1'b0;
      end else if (write_hit[WR_LAT-1][bank]) begin
        word_known[bank] <= 1'b1;
        word[bank]       <= write_data[WR_LAT-1][bank];
      end
    end
  end

  // Sample the word before the write of the same edge
  assign read_hit[0] = re && (raddr == watch);
  assign read_any[0] = re;

  always_ff @(posedge clk) begin
    for (int stage = 1; stage < SAMPLE_LAT; stage++) begin
      read_hit[stage] <= !rst && read_hit[stage-1];
      read_any[stage] <= !rst && read_any[stage-1];
    end
  end

  // Present the sampled word after the read latency
  always_ff @(posedge clk) begin
    data_due[0]   <= !rst && read_hit[SAMPLE_LAT-1];
    data_any[0]   <= !rst && read_any[SAMPLE_LAT-1];
    data_known[0] <= word_known;
    data_word[0]  <= word;
    for (int stage = 1; stage < DATA_STAGES; stage++) begin
      data_due[stage]   <= !rst && data_due[stage-1];
      data_any[stage]   <= !rst && data_any[stage-1];
      data_known[stage] <= data_known[stage-1];
      data_word[stage]  <= data_word[stage-1];
    end
  end

  // Hold the shown word until the data of the next read
  always_comb begin
    if (data_any[DATA_STAGES-1]) begin
      shown_valid = data_due[DATA_STAGES-1] ? data_known[DATA_STAGES-1] : '0;
      shown_word  = data_word[DATA_STAGES-1];
    end else begin
      shown_valid = held_valid;
      shown_word  = held_word;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= '0;
    end else begin
      held_valid <= shown_valid;
    end
    held_word <= shown_word;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    always_comb begin
      if (started && shown_valid[bank]) begin
        if (data_any[DATA_STAGES-1]) begin
          read_data : assert (rdata[bank] == shown_word[bank]);
        end else begin
          held_data : assert (rdata[bank] == shown_word[bank]);
        end
      end
    end
  end

  // Tie the watched tile word to the reference
  // The k-induction needs this, because the tile contents outlast any
  // number of steps. The tile paths follow the tile build of the wrapper.
  // The banks of a packed word lie side by side from bit 0 of the tile.
  for (genvar cluster = 0; cluster < 2; cluster++) begin : g_watch_cluster
    for (genvar group = 0; group < 2; group++) begin : g_watch_group
      if (SINGLE) begin : g_sp_tile
        assign tile_words[cluster*2+group] = (BANKS * WIDTH)'(
            g_sp.u_ram.g_tree.g_cluster[cluster].g_group[group].u_group.g_row[0].g_col[0].u_tile.mem[
            watch[TILE_AW-1:0]]);
      end else if (PACKED) begin : g_pack_tile
        assign tile_words[cluster*2+group] = (BANKS * WIDTH)'(
            g_pack.u_ram.g_macro.g_tree.g_cluster[cluster].g_group[group].u_group.g_row[0].g_col[0].u_tile.mem[
            watch[TILE_AW-1:0]]);
      end else begin : g_1r1w_tile
        assign tile_words[cluster*2+group] = (BANKS * WIDTH)'(
            g_1r1w.u_ram.g_tree.g_cluster[cluster].g_group[group].u_group.g_row[0].g_col[0].u_tile.mem[
            watch[TILE_AW-1:0]]);
      end
    end
  end

  assign tile_word = tile_words[watch[AW-1-:2]];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold
    always_comb begin
      if (started && word_known[bank]) begin
        tile_holds_word : assert (tile_word[bank] == word[bank]);
      end
    end
  end

`ifdef GR_COVER
  logic read_q;
  logic read_cluster_q;

  always_ff @(posedge clk) begin
    read_q         <= re;
    read_cluster_q <= raddr[AW-1];
  end

  // Reach checked reads in both clusters, a read right behind a write of
  // new data, a held word across a landing write, and a watched read
  // behind one of the other cluster
  always_comb begin
    if (started) begin
      checked_read_cluster0 :
      cover (data_due[DATA_STAGES-1] && (&data_known[DATA_STAGES-1]) && !watch[AW-1]);
      checked_read_cluster1 :
      cover (data_due[DATA_STAGES-1] && (&data_known[DATA_STAGES-1]) && watch[AW-1]);
      read_behind_write : cover ((&word_known) && read_hit[0] && (&write_hit[1]) && (write_data[1] != word));
      held_over_write : cover ((&held_valid) && !data_any[DATA_STAGES-1] && (&write_hit[WR_LAT-1]) &&
                               (write_data[WR_LAT-1] != held_word));
      read_behind_other_cluster :
      cover ((&word_known) && read_hit[0] && read_q && (read_cluster_q != watch[AW-1]));
    end
  end

  // Reach a two-port read that samples the word at the edge of its write
  if (!SINGLE) begin : g_cover_landing
    always_comb begin
      if (started) begin
        read_meets_landing : cover ((&word_known) && read_hit[SAMPLE_LAT-1] && (&write_hit[WR_LAT-1]) &&
                                    (write_data[WR_LAT-1] != word));
      end
    end
  end

  // Reach a write of one bank beside a known word
  if (BANKS > 1) begin : g_cover_bank
    always_comb begin
      if (started) begin
        one_bank_write : cover ((&word_known) && (write_hit[WR_LAT-1] == BANKS'(1)) &&
                                (write_data[WR_LAT-1][0] != word[0]));
      end
    end
  end
`endif

endmodule
