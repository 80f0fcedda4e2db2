// Route rebuilder node stream

module gr_build_stream
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  state_e                  state,
    input  logic   [   LEVEL_W-1:0] cur,
    input  logic   [   LEVEL_W-1:0] depth_q,
    input  logic                    is_add,
    input  logic   [     LEN_W-1:0] cmd_len,
    input  run_t                    add_run,
    input  run_t                    cover_run,
    input  logic   [    STRIDE-1:0] key_byte_q     [LEVELS],
    input  logic   [    STRIDE-1:0] range_mask_q,
    input  node_t                   lv_node        [LEVELS],
    input  logic   [    LEVELS-1:0] lv_virtual,
    input  run_t                    lv_fill        [LEVELS],
    input  logic   [     LAT_W-1:0] run_rd_extra,
    input  run_t   [ RUN_BANKS-1:0] run_rdata,
    input  run_t                    sub_run,
    input  logic   [    RUN_AW-1:0] head_base_q,
    input  logic   [    RUN_AW-1:0] tail_base_q,
    input  logic                    buf_rd_en,
    input  logic   [     ROW_W-1:0] buf_rd_row,
    output run_t   [ RUN_BANKS-1:0] buf_rdata,
    output logic                    lanes_rd_en,
    output logic   [RUN_ROW_AW-1:0] lanes_rd_row,
    output logic                    commit_en,
    output logic                    commit_last,
    output logic   [     CNT_W-1:0] node_count,
    output logic                    node_changed,
    output logic   [     CNT_W-1:0] node_old_count,
    output run_t                    node_first,
    output node_t                   node_sparse,
    output node_t                   node_dense,
    output logic                    node_collapse,
    output logic                    cover_note,
    output logic   [    STRIDE-1:0] cover_first,
    output logic   [    STRIDE-1:0] cover_final,
    output logic                    cover_child_hit
);

  // Stream
  node_t                             stream_node;
  logic                              stream_virtual;
  run_t                              stream_fill;
  logic  [    CNT_W-1:0]             fetch_entry;
  logic  [   STRIDE-1:0]             fetch_idx;
  logic  [   STRIDE-1:0]             fetch_idx_next;
  logic                              fetch_go;
  logic  [    CNT_W-1:0]             fetch_end;
  logic  [   STRIDE-1:0]             range_low;
  logic  [    CNT_W-1:0]             range_high;
  logic  [   STRIDE-1:0]             range_span;
  logic  [    CNT_W-1:0]             s1_end;
  logic  [    CNT_W-1:0]             s2_end;
  logic                              s1_valid;
  logic  [   STRIDE-1:0]             s1_entry;
  logic  [   STRIDE-1:0]             s1_idx;
  logic                              s2_valid;
  logic  [   STRIDE-1:0]             s2_entry;
  logic  [   STRIDE-1:0]             s2_idx;
  run_t                              s2_old;
  logic                              s2_apply;
  run_t                              s2_new;
  logic                              mode_path;
  logic                              mode_range;

  // Wide stream of a dense node
  logic                              stream_wide;
  logic                              lanes_valid;
  logic                              lanes_last;
  logic  [    ROW_W-1:0]             lanes_group;
  logic  [RUN_BANKS-1:0][STRIDE-1:0] lanes_idx;
  run_t  [RUN_BANKS-1:0]             lanes_old;
  logic  [RUN_BANKS-1:0]             lanes_hit;
  run_t  [RUN_BANKS-1:0]             lanes_new;
  logic                              wide_valid_q;
  logic                              wide_last_q;
  logic  [    ROW_W-1:0]             wide_group_q;
  logic  [RUN_BANKS-1:0][STRIDE-1:0] wide_idx_q;
  logic  [RUN_BANKS-1:0]             wide_hit_q;
  run_t  [RUN_BANKS-1:0]             wide_old_q;
  run_t  [RUN_BANKS-1:0]             wide_new_q;

  // Commit of rebuilt entries
  logic  [RUN_BANKS-1:0]             commit_lanes;
  logic  [RUN_BANKS-1:0][STRIDE-1:0] commit_entry;
  logic  [RUN_BANKS-1:0][STRIDE-1:0] commit_idx;
  logic  [RUN_BANKS-1:0]             commit_hit;
  logic  [    CNT_W-1:0]             commit_old_count;
  run_t  [RUN_BANKS-1:0]             commit_old;
  run_t  [RUN_BANKS-1:0]             commit_new;

  assign mode_path = (cur < depth_q);
  assign mode_range = (cur == depth_q);

  // Collapse a uniform node only into an entry as short as its leaf
  assign node_collapse = (node_count == CNT_W'(1)) && !node_first.child &&
      ((cur == '0) ? (run_as_leaf(
      node_first
  ).len == '0) : (LEN_EXT_W'(run_as_leaf(
      node_first
  ).len) <= LEN_EXT_W'(cur) * LEN_EXT_W'(STRIDE)));

  // Collect the rebuilt runs of every level
  gr_build_collect u_collect (
      .clk             (clk),
      .rst             (rst),
      .init            (state == ST_NODE_INIT),
      .commit_en       (commit_en),
      .commit_lanes    (commit_lanes),
      .commit_entry    (commit_entry),
      .commit_old      (commit_old),
      .commit_new      (commit_new),
      .commit_last     (commit_last),
      .commit_old_count(commit_old_count),
      .head            (head_base_q),
      .tail            (tail_base_q),
      .rd_en           (buf_rd_en),
      .rd_row          (buf_rd_row),
      .rd_data         (buf_rdata),
      .count           (node_count),
      .changed         (node_changed),
      .old_count       (node_old_count),
      .first           (node_first),
      .sparse_node     (node_sparse),
      .dense_node      (node_dense)
  );

  // Fetch a segment every cycle until the last entry
  assign fetch_go   = (state == ST_STREAM) && !stream_wide && !fetch_entry[STRIDE];

  // Find the run index and the end of the next segment
  assign range_low  = key_byte_q[depth_q] & range_mask_q;
  assign range_span = ~range_mask_q;
  assign range_high = CNT_W'(range_low) + CNT_W'(range_span) + 1'b1;

  gr_build_fetch u_fetch (
      .node      (stream_node),
      .fill_only (stream_virtual),
      .entry_in  (fetch_entry[STRIDE-1:0]),
      .idx       (fetch_idx),
      .mode_range(mode_range),
      .mode_path (mode_path),
      .range_low (range_low),
      .range_high(range_high),
      .path_entry(key_byte_q[cur]),
      .idx_next  (fetch_idx_next),
      .seg_end   (fetch_end)
  );

  // Expand a dense node a row of entries at a time
  gr_build_lanes #(
      .LAT_MAX(LAT_MAX),
      .LAT_W  (LAT_W)
  ) u_lanes (
      .clk     (clk),
      .rst     (rst),
      .load    (state == ST_STREAM_START),
      .node    (lv_node[cur]),
      .rd_extra(run_rd_extra),
      .go      ((state == ST_STREAM) && stream_wide),
      .rd_en   (lanes_rd_en),
      .rd_row  (lanes_rd_row),
      .rd_data (run_rdata),
      .valid   (lanes_valid),
      .last    (lanes_last),
      .group   (lanes_group),
      .idx     (lanes_idx),
      .old_runs(lanes_old)
  );

  // New run of an entry that the change reaches
  // A path entry takes the rebuilt child. A leaf no longer than an add, or
  // exactly as long as a delete, takes the new word.
  function automatic run_t change_run(input run_t old_run, input logic hit);
    run_t new_run;
    new_run = old_run;
    if (hit) begin
      if (mode_path) begin
        new_run = sub_run;
      end else if (!old_run.child) begin
        if (is_add && (run_as_leaf(old_run).len <= cmd_len)) begin
          new_run = add_run;
        end else if (!is_add && (run_as_leaf(old_run).len == cmd_len)) begin
          new_run = cover_run;
        end
      end
    end
    return new_run;
  endfunction

  function automatic logic entry_hit(input logic [STRIDE-1:0] entry);
    return (mode_path && (entry == key_byte_q[cur])) ||
        (mode_range && (((entry ^ key_byte_q[cur]) & range_mask_q) == '0));
  endfunction

  // Stream pipeline
  always_ff @(posedge clk) begin
    unique case (state)
      ST_NODE_INIT: begin
        fetch_entry <= '0;
        fetch_idx   <= '0;
      end
      ST_STREAM: begin
        if (fetch_go) begin
          fetch_entry <= fetch_end;
          fetch_idx   <= fetch_idx_next;
        end
      end
      default: begin
      end
    endcase

    if (state == ST_STREAM_START) begin
      stream_node <= lv_node[cur];
      stream_virtual <= lv_virtual[cur];
      stream_fill <= lv_fill[cur];
      stream_wide <= !lv_virtual[cur] && !node_is_sparse(lv_node[cur]);
    end

    s1_valid <= fetch_go;
    s1_entry <= fetch_entry[STRIDE-1:0];
    s1_idx   <= fetch_idx_next;
    s1_end   <= fetch_end;

    s2_valid <= (state == ST_STREAM) && s1_valid;
    s2_entry <= s1_entry;
    s2_idx   <= s1_idx;
    s2_end   <= s1_end;
    if (stream_virtual) begin
      s2_old <= stream_fill;
    end else begin
      s2_old <= sparse_run(stream_node, int'(s1_idx[SPARSE_CNT_W-1:0]));
    end
  end

  // Apply the change to the oldest segment of the stream
  assign s2_apply = entry_hit(s2_entry);
  assign s2_new   = change_run(s2_old, s2_apply);

  // Apply the change to every lane of the wide stream
  always_comb begin
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      lanes_hit[lane] = entry_hit({lanes_group, RUN_BANK_W'(lane)});
      lanes_new[lane] = change_run(lanes_old[lane], lanes_hit[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wide_valid_q <= 1'b0;
    end else begin
      wide_valid_q <= lanes_valid;
    end
  end

  always_ff @(posedge clk) begin
    wide_last_q  <= lanes_last;
    wide_group_q <= lanes_group;
    wide_idx_q   <= lanes_idx;
    wide_hit_q   <= lanes_hit;
    wide_old_q   <= lanes_old;
    wide_new_q   <= lanes_new;
  end

  // Commit a segment or a row of entries
  always_comb begin
    commit_lanes = '0;
    commit_entry = '0;
    commit_idx   = '0;
    commit_hit   = '0;
    commit_old   = '0;
    commit_new   = '0;
    if (stream_wide) begin
      commit_en = (state == ST_STREAM) && wide_valid_q;
      commit_lanes = '1;
      for (int lane = 0; lane < RUN_BANKS; lane++) begin
        commit_entry[lane] = {wide_group_q, RUN_BANK_W'(lane)};
      end
      commit_idx = wide_idx_q;
      commit_hit = wide_hit_q;
      commit_old = wide_old_q;
      commit_new = wide_new_q;
      commit_last = wide_last_q;
      commit_old_count = CNT_W'(wide_idx_q[RUN_BANKS-1]) + 1'b1;
    end else begin
      commit_en = (state == ST_STREAM) && s2_valid;
      commit_lanes[0] = 1'b1;
      commit_entry[0] = s2_entry;
      commit_idx[0] = s2_idx;
      commit_hit[0] = s2_apply;
      commit_old[0] = s2_old;
      commit_new[0] = s2_new;
      commit_last = (s2_end == CNT_W'(FANOUT));
      commit_old_count = CNT_W'(s2_idx) + 1'b1;
    end
  end

  // Note the run window of the range in the depth node
  always_comb begin
    cover_first = '0;
    cover_final = '0;
    cover_child_hit = 1'b0;
    for (int lane = RUN_BANKS - 1; lane >= 0; lane--) begin
      if (commit_lanes[lane] && commit_hit[lane]) begin
        cover_first = commit_idx[lane];
      end
    end
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      if (commit_lanes[lane] && commit_hit[lane]) begin
        cover_final = commit_idx[lane];
        if (commit_old[lane].child) begin
          cover_child_hit = 1'b1;
        end
      end
    end
  end

  assign cover_note = commit_en && mode_range && ((commit_lanes & commit_hit) != '0) &&
      !stream_virtual;

endmodule
