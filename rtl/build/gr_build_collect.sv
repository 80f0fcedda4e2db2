// Rebuilt runs and node words per level

module gr_build_collect
  import gr_pkg::*;
(
    input  logic                          clk,
    input  logic  [          LEVEL_W-1:0] level,
    input  logic                          init,
    input  logic                          commit_en,
    input  logic  [           STRIDE-1:0] commit_entry,
    input  logic  [           STRIDE-1:0] commit_idx,
    input  run_t                          commit_old,
    input  run_t                          commit_new,
    input  logic                          commit_last,
    input  logic  [           RUN_AW-1:0] base,
    input  logic                          rd_en,
    input  logic  [STRIDE-RUN_BANK_W-1:0] rd_row,
    output run_t  [        RUN_BANKS-1:0] rd_data,
    output logic  [             STRIDE:0] count,
    output logic                          changed,
    output logic  [             STRIDE:0] old_count,
    output run_t                          first,
    output node_t                         sparse_node,
    output node_t                         dense_node
);

  localparam int unsigned CNT_W = STRIDE + 1;

  logic [      CNT_W-1:0]             lv_count        [LEVELS];
  run_t                               lv_prev         [LEVELS];
  logic [     FANOUT-1:0]             lv_bitmap       [LEVELS];
  run_t [SPARSE_RUNS-1:0]             lv_sparse_runs  [LEVELS];
  logic [SPARSE_RUNS-1:0][STRIDE-1:0] lv_sparse_starts[LEVELS];
  logic [     LEVELS-1:0]             lv_changed;
  logic [      CNT_W-1:0]             lv_old_count    [LEVELS];

  // Sparse node word of a rebuilt level
  function automatic node_t sparse_word(input run_t [SPARSE_RUNS-1:0] runs,
                                        input logic [SPARSE_RUNS-1:0][STRIDE-1:0] starts,
                                        input logic [CNT_W-1:0] run_count);
    node_t word;
    word = '0;
    word[NODE_FMT_BIT] = NODE_SPARSE;
    for (int unsigned run = 0; run < SPARSE_RUNS; run++) begin
      if (CNT_W'(run) < run_count) begin
        word[SPARSE_RUN_LSB+run*RUN_W+:RUN_W] = runs[run];
        if (run > 0) begin
          word[SPARSE_START_LSB+(run-1)*STRIDE+:STRIDE] = starts[run];
        end
      end
    end
    word[SPARSE_LAST_LSB+:SPARSE_CNT_W] = SPARSE_CNT_W'(run_count - 1'b1);
    return word;
  endfunction

  function automatic node_t dense_word(input logic [FANOUT-1:0] bitmap,
                                       input logic [RUN_AW-1:0] block_base);
    node_t word;
    word = '0;
    word[NODE_FMT_BIT] = NODE_DENSE;
    word[DENSE_BITMAP_LSB+:FANOUT] = bitmap;
    word[DENSE_BASE_LSB+:RUN_AW] = block_base;
    return word;
  endfunction

  // A run starts where the entry differs from the one before
  logic commit_start;

  assign commit_start = (commit_entry == '0) || (commit_new != lv_prev[level]);

  // Rebuilt node contents
  always_ff @(posedge clk) begin
    if (init) begin
      lv_count[level] <= '0;
      lv_bitmap[level] <= '0;
      lv_sparse_runs[level] <= '0;
      lv_sparse_starts[level] <= '0;
      lv_changed[level] <= 1'b0;
    end else if (commit_en) begin
      lv_prev[level] <= commit_new;
      if (commit_start) begin
        lv_count[level] <= lv_count[level] + 1'b1;
        lv_bitmap[level][commit_entry] <= 1'b1;
        if (lv_count[level] < CNT_W'(SPARSE_RUNS)) begin
          lv_sparse_runs[level][lv_count[level][SPARSE_CNT_W-1:0]]   <= commit_new;
          lv_sparse_starts[level][lv_count[level][SPARSE_CNT_W-1:0]] <= commit_entry;
        end
      end
      if (commit_new != commit_old) begin
        lv_changed[level] <= 1'b1;
      end
      if (commit_last) begin
        lv_old_count[level] <= CNT_W'(commit_idx) + 1'b1;
      end
    end
  end

  // Buffer the runs of every rebuilt level
  gr_build_runbuf u_runbuf (
      .clk     (clk),
      .wr_en   (commit_en && commit_start),
      .wr_level(level),
      .wr_index(lv_count[level][STRIDE-1:0]),
      .wr_data (commit_new),
      .rd_en   (rd_en),
      .rd_level(level),
      .rd_row  (rd_row),
      .rd_data (rd_data)
  );

  // Present the node of the current level
  assign count = lv_count[level];
  assign changed = lv_changed[level];
  assign old_count = lv_old_count[level];
  assign first = lv_sparse_runs[level][0];
  assign sparse_node = sparse_word(lv_sparse_runs[level], lv_sparse_starts[level], lv_count[level]);
  assign dense_node = dense_word(lv_bitmap[level], base);

endmodule
