// Route rebuilder in-place rewrite

module gr_build_cover
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                    clk,
    input  state_e                  state,
    input  logic   [   LEVEL_W-1:0] cur,
    input  logic   [   LEVEL_W-1:0] depth_q,
    input  logic                    is_add,
    input  logic   [     LEN_W-1:0] cmd_len,
    input  logic                    cmd_family,
    input  run_t                    add_run,
    input  run_t                    cover_run,
    input  logic                    rd_ready,
    input  run_t   [ RUN_BANKS-1:0] run_rdata,
    input  node_t                   lv_node          [LEVELS],
    input  logic   [    STRIDE-1:0] walk_index,
    input  logic                    cover_note,
    input  logic                    cover_seen_q,
    input  logic   [    STRIDE-1:0] cover_first,
    input  logic   [    STRIDE-1:0] cover_final,
    output logic   [ RUN_BANKS-1:0] cover_write_mask,
    output logic                    cover_descend,
    output logic   [   NODE_AW-1:0] cover_child_index,
    output logic                    cover_more,
    output logic   [RUN_ROW_AW-1:0] cover_run_row,
    output node_t                   cover_node_word,
    output logic   [ RUN_BANKS-1:0] cover_run_wmask,
    output run_t   [ RUN_BANKS-1:0] cover_run_wdata
);

  logic [    STRIDE-1:0] cover_low_q;
  logic [    STRIDE-1:0] cover_high_q;
  logic [     ROW_W-1:0] cover_row     [LEVELS];
  logic [    STRIDE-1:0] cover_last    [LEVELS];
  logic [ RUN_BANKS-1:0] cover_pending [LEVELS];
  run_t [ RUN_BANKS-1:0] cover_words   [LEVELS];
  logic [ RUN_BANKS-1:0] cover_child;
  logic [ RUN_BANKS-1:0] cover_change;
  run_t [ RUN_BANKS-1:0] cover_new;
  logic [RUN_BANK_W-1:0] cover_pick;
  logic [   LEVEL_W-1:0] last_level;
  logic [RUN_BANK_W-1:0] cover_swap_q;
  run_t [ RUN_BANKS-1:0] cover_old_row;

  // Covered walk state per level
  always_ff @(posedge clk) begin
    if (cover_note) begin
      if (!cover_seen_q) begin
        cover_low_q <= cover_first;
      end
      cover_high_q <= cover_final;
    end

    unique case (state)
      ST_COVER_START: begin
        cover_row[depth_q]  <= cover_low_q[STRIDE-1:RUN_BANK_W];
        cover_last[depth_q] <= cover_high_q;
      end
      ST_COVER_DATA: begin
        if (rd_ready) begin
          cover_words[cur]   <= cover_new;
          cover_pending[cur] <= cover_child;
          cover_write_mask   <= cover_change & {RUN_BANKS{cur != depth_q}};
        end
      end
      ST_COVER_WRITE: begin
        if (cover_pending[cur] == '0 && cover_more) begin
          cover_row[cur] <= cover_row[cur] + 1'b1;
        end
      end
      ST_COVER_NEXT: begin
        if (cover_pending[cur] != '0) begin
          cover_pending[cur][cover_pick] <= 1'b0;
        end else if (cover_more) begin
          cover_row[cur] <= cover_row[cur] + 1'b1;
        end
      end
      ST_COVER_ROW: begin
        cover_swap_q <= node_is_sparse(lv_node[cur]) ? '0 :
            dense_run_swap(lv_node[cur], cover_row[cur]);
      end
      ST_COVER_NODE: begin
        cover_row[cur] <= '0;
      end
      ST_COVER_LAST: begin
        cover_last[cur] <= walk_index;
      end
      default: begin
      end
    endcase
  end

  // Rewrite one row of covered run words
  // A leaf no longer than an add, or exactly as long as a delete, takes the
  // new word. Child pointers stay, and are followed below the depth node.
  assign last_level = (cmd_family == FAMILY_V6) ? LEVEL_W'(LEVELS - 1) : LEVEL_W'(V4_LEVELS - 1);

  always_comb begin
    node_t node;
    logic [RUN_BANKS-1:0] unused_mask;
    node = lv_node[cur];
    run_row_swap(cover_swap_q, '1, run_rdata, unused_mask, cover_old_row);
    for (int bank = 0; bank < RUN_BANKS; bank++) begin
      logic [STRIDE-1:0] index;
      logic in_window;
      run_t old_run;
      index = {cover_row[cur], RUN_BANK_W'(bank)};
      in_window = (index <= cover_last[cur]) && ((cur != depth_q) || (index >= cover_low_q));
      if (node_is_sparse(node)) begin
        old_run = (bank < SPARSE_RUNS) ? sparse_run(node, bank) : '0;
      end else begin
        old_run = cover_old_row[bank];
      end
      cover_new[bank] = old_run;
      if (in_window && !old_run.child && (cur != depth_q)) begin
        if (is_add && (run_as_leaf(old_run).len <= cmd_len)) begin
          cover_new[bank] = add_run;
        end else if (!is_add && (run_as_leaf(old_run).len == cmd_len)) begin
          cover_new[bank] = cover_run;
        end
      end
      cover_child[bank]  = in_window && old_run.child && (cur < last_level);
      cover_change[bank] = in_window && (cover_new[bank] != old_run);
    end
  end

  // Pick the next child of the row and look for a further row
  always_comb begin
    cover_pick = '0;
    for (int bank = RUN_BANKS - 1; bank >= 0; bank--) begin
      if (cover_pending[cur][bank]) begin
        cover_pick = RUN_BANK_W'(bank);
      end
    end
  end

  assign cover_descend = (cover_pending[cur] != '0);
  assign cover_child_index = run_as_child(cover_words[cur][cover_pick]);
  assign cover_more = !node_is_sparse(lv_node[cur]) &&
      ((CNT_W'(cover_row[cur]) + 1'b1) << RUN_BANK_W <= CNT_W'(cover_last[cur]));
  assign cover_run_row = dense_run_row(lv_node[cur], cover_row[cur]);

  // Sparse node word with its rewritten runs
  always_comb begin
    cover_node_word = lv_node[cur];
    for (int run = 0; run < SPARSE_RUNS; run++) begin
      if (run < RUN_BANKS) begin
        cover_node_word[SPARSE_RUN_LSB+run*RUN_W+:RUN_W] = cover_words[cur][run];
      end
    end
  end

  // Put the changed words of the row back in bank order
  always_comb begin
    run_row_swap(cover_swap_q, cover_write_mask, cover_words[cur], cover_run_wmask,
                 cover_run_wdata);
  end

endmodule
