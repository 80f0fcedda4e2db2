// Rebuilt runs and node words

module gr_build_collect
  import gr_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst,
    input  logic                                        init,
    input  logic                                        commit_en,
    input  logic  [        RUN_BANKS-1:0]               commit_lanes,
    input  logic  [        RUN_BANKS-1:0][  STRIDE-1:0] commit_entry,
    input  run_t  [        RUN_BANKS-1:0]               commit_old,
    input  run_t  [        RUN_BANKS-1:0]               commit_new,
    input  logic                                        commit_last,
    input  logic  [             STRIDE:0]               commit_old_count,
    input  logic  [           RUN_AW-1:0]               head,
    input  logic  [           RUN_AW-1:0]               tail,
    input  logic                                        rd_en,
    input  logic  [STRIDE-RUN_BANK_W-1:0]               rd_row,
    output run_t  [        RUN_BANKS-1:0]               rd_data,
    output logic  [             STRIDE:0]               count,
    output logic                                        changed,
    output logic  [             STRIDE:0]               old_count,
    output run_t                                        first,
    output node_t                                       sparse_node,
    output node_t                                       dense_node
);

  localparam int unsigned CNT_W = STRIDE + 1;
  localparam int unsigned ROW_W = STRIDE - RUN_BANK_W;

  logic [      CNT_W-1:0]                          count_q;
  run_t                                            prev_q;
  logic [     FANOUT-1:0]                          bitmap_q;
  run_t [SPARSE_RUNS-1:0]                          sparse_runs_q;
  logic [SPARSE_RUNS-1:0][STRIDE-1:0]              sparse_starts_q;
  logic                                            changed_q;
  logic [      CNT_W-1:0]                          old_count_q;

  logic [  RUN_BANKS-1:0]                          lane_start;
  logic [  RUN_BANKS-1:0][ CNT_W-1:0]              lane_pos;
  logic [      CNT_W-1:0]                          added;
  logic                                            lane_changed;
  run_t                                            last_new;
  logic [  RUN_BANKS-1:0]                          bank_we;
  logic [  RUN_BANKS-1:0][ ROW_W-1:0]              bank_row;
  run_t [  RUN_BANKS-1:0]                          bank_data;

  // Sparse node word of the rebuilt level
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

  // Find the run starts and their places in the new run list
  // A lane starts a run where its new run differs from the lane before, or
  // from the last run committed for lane 0. Valid lanes are contiguous from lane 0.
  always_comb begin
    logic [CNT_W-1:0] position;
    position = count_q;
    lane_changed = 1'b0;
    last_new = prev_q;
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      run_t neighbour;
      neighbour = (lane == 0) ? prev_q : commit_new[(lane == 0) ? 0 : lane-1];
      lane_start[lane] = commit_lanes[lane] &&
          ((commit_entry[lane] == '0) || (commit_new[lane] != neighbour));
      lane_pos[lane] = position;
      if (lane_start[lane]) begin
        position = position + 1'b1;
      end
      if (commit_lanes[lane]) begin
        last_new = commit_new[lane];
        if (commit_new[lane] != commit_old[lane]) begin
          lane_changed = 1'b1;
        end
      end
    end
    added = position - count_q;
  end

  // Route each new run to the bank of its index
  always_comb begin
    bank_we   = '0;
    bank_row  = '0;
    bank_data = '0;
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      logic [RUN_BANK_W-1:0] bank;
      bank = lane_pos[lane][RUN_BANK_W-1:0];
      if (lane_start[lane]) begin
        bank_we[bank]   = 1'b1;
        bank_row[bank]  = lane_pos[lane][STRIDE-1:RUN_BANK_W];
        bank_data[bank] = commit_new[lane];
      end
    end
  end

  // Rebuilt node contents
  // Clear the node contents at reset too, so that no unknown run count reaches
  // the rebuilder's control before the first command clears it.
  always_ff @(posedge clk) begin
    if (rst || init) begin
      count_q <= '0;
      bitmap_q <= '0;
      sparse_runs_q <= '0;
      sparse_starts_q <= '0;
      changed_q <= 1'b0;
    end else if (commit_en) begin
      prev_q  <= last_new;
      count_q <= count_q + added;
      for (int lane = 0; lane < RUN_BANKS; lane++) begin
        if (lane_start[lane]) begin
          bitmap_q[commit_entry[lane]] <= 1'b1;
          if (lane_pos[lane] < CNT_W'(SPARSE_RUNS)) begin
            sparse_runs_q[lane_pos[lane][SPARSE_CNT_W-1:0]]   <= commit_new[lane];
            sparse_starts_q[lane_pos[lane][SPARSE_CNT_W-1:0]] <= commit_entry[lane];
          end
        end
      end
      if (lane_changed) begin
        changed_q <= 1'b1;
      end
      if (commit_last) begin
        old_count_q <= commit_old_count;
      end
    end
  end

  // Buffer the new runs
  gr_build_runbuf u_runbuf (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (bank_we & {RUN_BANKS{commit_en}}),
      .wr_row (bank_row),
      .wr_data(bank_data),
      .rd_en  (rd_en),
      .rd_row (rd_row),
      .rd_data(rd_data)
  );

  // Present the rebuilt node
  assign count = count_q;
  assign changed = changed_q;
  assign old_count = old_count_q;
  assign first = sparse_runs_q[0];
  assign sparse_node = sparse_word(sparse_runs_q, sparse_starts_q, count_q);
  assign dense_node = dense_word(bitmap_q, head, head_order(count_q), tail);

endmodule
