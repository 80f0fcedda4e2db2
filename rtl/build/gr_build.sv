// Route rebuilder

module gr_build
  import gr_pkg::*;
(
    input logic                clk,
    input logic                rst,
          gr_cmd_if.engine     cmd,
          gr_pool_ctl_if.build ctl  [LEVELS],
          gr_alloc_if.build    alloc,
          gr_csr_if.build      csr
);

  localparam int unsigned CNT_W = STRIDE + 1;
  localparam int unsigned ROW_W = STRIDE - RUN_BANK_W;
  localparam int unsigned STRIDE_SHIFT = $clog2(STRIDE);
  localparam int unsigned LEN_EXT_W = LEN_W + LEVEL_W + 1;

  // Largest latency of a pool table over the levels
  function automatic int unsigned level_max(input level_table_t lat_table);
    int unsigned most;
    most = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      most = max_lat(most, lat_table[level]);
    end
    return most;
  endfunction

  localparam int unsigned LAT_MAX = max_lat(
      max_lat(level_max(NODE_CTL_RD_LAT), level_max(RUN_CTL_RD_LAT)),
      max_lat(level_max(NODE_WR_LAT), level_max(RUN_WR_LAT))
  );
  localparam int unsigned LAT_W = $clog2(LAT_MAX + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + LAT_MAX + 1);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_DFLT_READ,
    ST_DFLT_DATA,
    ST_DFLT_WRITE,
    ST_NODE_READ,
    ST_NODE_DATA,
    ST_WALK_INDEX,
    ST_WALK_RUN_READ,
    ST_WALK_RUN_DATA,
    ST_WALK_STEP,
    ST_NODE_INIT,
    ST_STREAM_START,
    ST_STREAM,
    ST_NODE_END,
    ST_RUN_REQ,
    ST_RUN_WAIT,
    ST_RUN_COPY,
    ST_NODE_REQ,
    ST_NODE_WAIT,
    ST_NODE_WRITE,
    ST_RETIRE_NODE,
    ST_RETIRE_RUN,
    ST_RETIRE_TAIL,
    ST_RETURN,
    ST_COVER_START,
    ST_COVER_ROW,
    ST_COVER_DATA,
    ST_COVER_WRITE,
    ST_COVER_NEXT,
    ST_COVER_READ,
    ST_COVER_NODE,
    ST_COVER_COUNT,
    ST_COVER_LAST,
    ST_PUBLISH,
    ST_ABORT,
    ST_CPL
  } state_e;

  typedef enum logic [1:0] {
    RES_SAME,
    RES_RUN,
    RES_ROOT
  } result_e;

  typedef enum logic {
    PUB_ROOT,
    PUB_INPLACE
  } publish_e;

  // Command state
  state_e                                    state;
  opcode_e                                   cmd_opcode;
  logic      [     TAG_W-1:0]                cmd_tag;
  logic      [     VRF_W-1:0]                cmd_vrf;
  logic                                      cmd_family;
  logic      [     LEN_W-1:0]                cmd_len;
  target_t                                   cmd_target;
  logic      [     LEN_W-1:0]                cmd_cover_len;
  logic                                      is_add;
  logic      [   LEVEL_W-1:0]                depth_q;
  logic      [    STRIDE-1:0]                range_mask_q;
  logic      [    STRIDE-1:0]                key_byte_q      [LEVELS];
  logic      [   LEVEL_W-1:0]                cur;
  root_ext_t                                 root_ext_q;
  logic      [   NODE_AW-1:0]                root_addr;
  run_t                                      add_run;
  run_t                                      cover_run;
  logic      [   DRAIN_W-1:0]                drain_count;

  // Per-level path state
  node_t                                     lv_node         [LEVELS];
  logic      [   NODE_AW-1:0]                lv_index        [LEVELS];
  logic      [    LEVELS-1:0]                lv_virtual;
  run_t                                      lv_fill         [LEVELS];
  logic      [    STRIDE-1:0]                lv_path_idx     [LEVELS];
  run_t                                      lv_path_old     [LEVELS];

  // Walk
  node_t                                     walk_node_q;
  logic      [    STRIDE-1:0]                walk_entry_q;
  logic      [    STRIDE-1:0]                walk_index;
  logic      [    STRIDE-1:0]                walk_index_q;
  logic                                      walk_wait_q;
  run_t                                      walk_old_q;
  logic      [RUN_BANK_W-1:0]                walk_bank_q;

  // Stream
  node_t                                     stream_node;
  logic                                      stream_virtual;
  run_t                                      stream_fill;
  logic      [     CNT_W-1:0]                fetch_entry;
  logic      [    STRIDE-1:0]                fetch_idx;
  logic      [    STRIDE-1:0]                fetch_idx_next;
  logic                                      fetch_go;
  logic      [     CNT_W-1:0]                fetch_end;
  logic      [    STRIDE-1:0]                range_low;
  logic      [     CNT_W-1:0]                range_high;
  logic      [    STRIDE-1:0]                range_span;
  logic      [     CNT_W-1:0]                s1_end;
  logic      [     CNT_W-1:0]                s2_end;
  logic                                      s1_valid;
  logic      [    STRIDE-1:0]                s1_entry;
  logic      [    STRIDE-1:0]                s1_idx;
  logic                                      s2_valid;
  logic      [    STRIDE-1:0]                s2_entry;
  logic      [    STRIDE-1:0]                s2_idx;
  run_t                                      s2_old;
  logic                                      s2_apply;
  run_t                                      s2_new;
  logic                                      mode_path;
  logic                                      mode_range;
  logic                                      node_collapse;

  // Wide stream of a dense node
  logic                                      stream_wide;
  logic                                      lanes_rd_en;
  logic      [RUN_ROW_AW-1:0]                lanes_rd_row;
  logic                                      lanes_valid;
  logic                                      lanes_last;
  logic      [     ROW_W-1:0]                lanes_group;
  logic      [ RUN_BANKS-1:0][   STRIDE-1:0] lanes_idx;
  run_t      [ RUN_BANKS-1:0]                lanes_old;
  logic      [ RUN_BANKS-1:0]                lanes_hit;
  run_t      [ RUN_BANKS-1:0]                lanes_new;
  logic                                      wide_valid_q;
  logic                                      wide_last_q;
  logic      [     ROW_W-1:0]                wide_group_q;
  logic      [ RUN_BANKS-1:0][   STRIDE-1:0] wide_idx_q;
  logic      [ RUN_BANKS-1:0]                wide_hit_q;
  run_t      [ RUN_BANKS-1:0]                wide_old_q;
  run_t      [ RUN_BANKS-1:0]                wide_new_q;

  // Covered descendants
  logic                                      cover_q;
  logic                                      cover_seen_q;
  logic                                      cover_publish_q;
  logic                                      cover_changed_q;
  logic                                      cover_note;
  logic      [    STRIDE-1:0]                cover_low_q;
  logic      [    STRIDE-1:0]                cover_high_q;
  logic      [     ROW_W-1:0]                cover_row       [LEVELS];
  logic      [    STRIDE-1:0]                cover_last      [LEVELS];
  logic      [ RUN_BANKS-1:0]                cover_pending   [LEVELS];
  run_t      [ RUN_BANKS-1:0]                cover_words     [LEVELS];
  logic      [ RUN_BANKS-1:0]                cover_write_mask;
  logic      [ RUN_BANKS-1:0]                cover_child;
  logic      [ RUN_BANKS-1:0]                cover_change;
  run_t      [ RUN_BANKS-1:0]                cover_new;
  logic      [RUN_BANK_W-1:0]                cover_pick;
  logic                                      cover_more;
  logic      [   LEVEL_W-1:0]                last_level;
  logic      [RUN_ROW_AW-1:0]                cover_run_row;
  logic      [RUN_BANK_W-1:0]                cover_swap_q;
  run_t      [ RUN_BANKS-1:0]                cover_old_row;
  logic      [ RUN_BANKS-1:0]                cover_run_wmask;
  run_t      [ RUN_BANKS-1:0]                cover_run_wdata;
  node_t                                     cover_node_word;

  // Commit of rebuilt entries
  logic                                      commit_en;
  logic      [ RUN_BANKS-1:0]                commit_lanes;
  logic      [ RUN_BANKS-1:0][   STRIDE-1:0] commit_entry;
  logic      [ RUN_BANKS-1:0][   STRIDE-1:0] commit_idx;
  logic      [ RUN_BANKS-1:0]                commit_hit;
  logic                                      commit_last;
  logic      [     CNT_W-1:0]                commit_old_count;
  run_t      [ RUN_BANKS-1:0]                commit_old;
  run_t      [ RUN_BANKS-1:0]                commit_new;
  logic      [    STRIDE-1:0]                cover_first;
  logic      [    STRIDE-1:0]                cover_final;
  logic                                      cover_child_hit;

  // Rebuilt node of the current level
  logic      [     CNT_W-1:0]                node_count;
  logic                                      node_changed;
  logic      [     CNT_W-1:0]                node_old_count;
  run_t                                      node_first;
  node_t                                     node_sparse;
  node_t                                     node_dense;

  // Result passed to the parent
  result_e                                   res_kind;
  run_t                                      res_run;
  run_t                                      sub_run;

  // New node
  node_t                                     new_node_q;
  logic      [   NODE_AW-1:0]                new_index_q;
  logic      [    RUN_AW-1:0]                head_base_q;
  logic      [    RUN_AW-1:0]                tail_base_q;
  logic                                      tail_req_q;
  logic                                      new_tail;
  logic                                      retry_q;
  logic      [       ROW_W:0]                copy_row;
  logic      [       ROW_W:0]                copy_rows;
  logic                                      cp1_valid;
  logic      [     ROW_W-1:0]                cp1_row;
  logic                                      cp2_valid;
  logic      [     ROW_W-1:0]                cp2_row;
  logic      [RUN_ROW_AW-1:0]                cp2_run_row;
  logic      [ RUN_BANKS-1:0]                cp2_mask;
  run_t      [ RUN_BANKS-1:0]                cp2_data;
  logic      [ RUN_BANKS-1:0]                copy_lane_mask;
  logic      [ RUN_BANKS-1:0]                copy_bank_mask;
  run_t      [ RUN_BANKS-1:0]                copy_bank_data;
  run_t      [ RUN_BANKS-1:0]                buf_rdata;
  logic                                      buf_rd_en;

  // Publish
  publish_e                                  pub_kind;
  logic      [   LEVEL_W-1:0]                pub_level;
  logic      [    STRIDE-1:0]                pub_idx;
  run_t                                      pub_run;
  logic                                      pub_node_valid;
  logic                                      pub_req_q;
  logic                                      pub_write;
  node_t                                     pub_node;
  logic      [    RUN_AW-1:0]                pub_addr;

  // Completion
  error_e                                    cpl_code_q;
  logic                                      cpl_no_change_q;
  logic      [   LEVEL_W-1:0]                cpl_level_q;
  logic                                      cpl_valid_q;

  // Allocator outputs
  logic                                      start_q;
  logic                                      abort_q;
  logic                                      retire_valid;
  blk_t                                      retire_blk;
  logic      [     CNT_W-1:0]                old_head;
  logic      [     CNT_W-1:0]                old_tail;

  // Control port, before the per-level fan-out
  logic      [   LEVEL_W-1:0]                drv_level;
  logic                                      drv_node_en;
  logic                                      drv_node_we;
  logic      [   NODE_AW-1:0]                drv_node_addr;
  node_t                                     drv_node_wdata;
  root_ext_t                                 drv_root_wdata;
  logic                                      drv_run_en;
  logic                                      alloc_ack;
  logic                                      alloc_ok;
  logic                                      drv_run_we;
  logic      [RUN_ROW_AW-1:0]                drv_run_row;
  logic      [ RUN_BANKS-1:0]                drv_run_wmask;
  run_t      [ RUN_BANKS-1:0]                drv_run_wdata;
  node_t     [    LEVELS-1:0]                node_rdata_all;
  root_ext_t                                 root_rdata;
  run_t      [    LEVELS-1:0][RUN_BANKS-1:0] run_rdata_all;
  node_t                                     node_rdata;
  run_t      [ RUN_BANKS-1:0]                run_rdata;

  // Control-copy latencies less one cycle, per level
  logic      [     LAT_W-1:0]                node_rd_extra   [LEVELS];
  logic      [     LAT_W-1:0]                run_rd_extra    [LEVELS];
  logic      [     LAT_W-1:0]                node_wr_extra   [LEVELS];
  logic      [     LAT_W-1:0]                run_wr_extra    [LEVELS];
  logic      [     LAT_W-1:0]                rd_left;
  logic                                      rd_ready;
  logic      [     LAT_W-1:0]                wr_extra;
  logic      [     LAT_W-1:0]                wr_left;
  logic      [     LAT_W-1:0]                wr_left_next;
  logic                                      wr_done;

  // Keep dense heads at least a row wide
  // A group of RUN_BANKS runs must lie in one block. Dense nodes hold more
  // than SPARSE_RUNS runs, so this holds while SPARSE_RUNS >= RUN_BANKS.
  if (SPARSE_RUNS < RUN_BANKS) begin : g_head_check
    $error("SPARSE_RUNS below RUN_BANKS allows dense heads narrower than a run row");
  end

  // Gather the control copies
  for (genvar level = 0; level < LEVELS; level++) begin : g_ctl
    assign ctl[level].node_en = drv_node_en && (drv_level == LEVEL_W'(level));
    assign ctl[level].node_we = drv_node_we;
    assign ctl[level].node_addr = drv_node_addr;
    assign ctl[level].node_wdata = drv_node_wdata;
    assign ctl[level].root_wdata = drv_root_wdata;
    assign ctl[level].run_en = drv_run_en && (drv_level == LEVEL_W'(level));
    assign ctl[level].run_we = drv_run_we;
    assign ctl[level].run_row = drv_run_row;
    assign ctl[level].run_wmask = drv_run_wmask;
    assign ctl[level].run_wdata = drv_run_wdata;
    assign node_rdata_all[level] = ctl[level].node_rdata;
    assign run_rdata_all[level] = ctl[level].run_rdata;
    assign node_rd_extra[level] = LAT_W'(NODE_CTL_RD_LAT[level] - 1);
    assign run_rd_extra[level] = LAT_W'(RUN_CTL_RD_LAT[level] - 1);
    assign node_wr_extra[level] = LAT_W'(NODE_WR_LAT[level] - 1);
    assign run_wr_extra[level] = LAT_W'(RUN_WR_LAT[level] - 1);
  end

  assign node_rdata = node_rdata_all[cur];
  assign root_rdata = ctl[0].root_rdata;
  assign run_rdata = run_rdata_all[cur];

  // Decode the command
  assign is_add = (cmd_opcode == OP_ROUTE_ADD);
  assign root_addr = NODE_AW'({cmd_family, cmd_vrf});
  assign add_run = run_leaf(cmd_len, cmd_target);
  assign cover_run = (cmd_cover_len == '0) ? run_leaf('0, '0) : run_leaf(cmd_cover_len, cmd_target);

  assign mode_path  = (cur < depth_q);
  assign mode_range = (cur == depth_q);

  // Collapse a uniform node only into an entry as short as its leaf
  assign node_collapse = (node_count == CNT_W'(1)) && !node_first.child &&
      ((cur == '0) ? (run_as_leaf(
      node_first
  ).len == '0) : (LEN_EXT_W'(run_as_leaf(
      node_first
  ).len) <= LEN_EXT_W'(cur) * LEN_EXT_W'(STRIDE)));

  // Command handshakes
  assign cmd.cmd_ready = (state == ST_IDLE) && csr.init_done && !rst;
  assign cmd.cpl_valid = cpl_valid_q && wr_done;
  always_comb begin
    cmd.cpl_data = '0;
    cmd.cpl_data.tag = cmd_tag;
    cmd.cpl_data.opcode = cmd_opcode;
    cmd.cpl_data.code = cpl_code_q;
    cmd.cpl_data.no_change = cpl_no_change_q;
    cmd.cpl_data.level = 4'(cpl_level_q);
  end

  // Allocator handshakes
  assign alloc.start = start_q;
  assign alloc.add_cmd = (state != ST_IDLE) && is_add;
  assign alloc.node_req = (state == ST_NODE_REQ);
  assign alloc.node_level = cur;
  assign alloc.run_req = (state == ST_RUN_REQ);
  assign alloc.run_level = cur;
  assign alloc.run_order = tail_req_q ? block_order(tail_count(node_count)) :
      head_order(node_count);
  assign alloc.retire_valid = retire_valid;
  assign alloc.retire_blk = retire_blk;
  assign alloc.publish_req = pub_req_q;
  assign alloc.abort = abort_q;

  // A copied path never fills the replaced-block list, so the full flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_retire_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_retire_full = alloc.retire_full;

  // Answer of the allocation request in flight
  assign alloc_ack = (state == ST_RUN_REQ) ? alloc.run_ack : alloc.node_ack;
  assign alloc_ok = (state == ST_RUN_REQ) ? alloc.run_ok : alloc.node_ok;

  // Runs of the replaced head and tail blocks
  assign old_head = CNT_W'(1) << dense_order(lv_node[cur]);
  assign old_tail = node_old_count - old_head;

  // Select the block to retire
  always_comb begin
    retire_valid = 1'b0;
    retire_blk = '0;
    retire_blk.level = cur;
    if (state == ST_RETIRE_NODE) begin
      retire_valid = !lv_virtual[cur] && (cur != '0);
      retire_blk.kind = BLK_NODE;
      retire_blk.addr = RUN_AW'(lv_index[cur]);
    end else if (state == ST_RETIRE_RUN) begin
      retire_valid = !lv_virtual[cur] && !node_is_sparse(lv_node[cur]);
      retire_blk.kind = BLK_RUN;
      retire_blk.order = dense_order(lv_node[cur]);
      retire_blk.addr = dense_head(lv_node[cur]);
    end else if (state == ST_RETIRE_TAIL) begin
      retire_valid = !lv_virtual[cur] && !node_is_sparse(lv_node[cur]) &&
          (node_old_count > old_head);
      retire_blk.kind = BLK_RUN;
      retire_blk.order = block_order(old_tail);
      retire_blk.addr = dense_tail(lv_node[cur]);
    end
  end

  // Find the run index of the path entry
  gr_build_index u_index (
      .clk  (clk),
      .node (walk_node_q),
      .entry(walk_entry_q),
      .index(walk_index)
  );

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
      .rd_row          (copy_row[ROW_W-1:0]),
      .rd_data         (buf_rdata),
      .count           (node_count),
      .changed         (node_changed),
      .old_count       (node_old_count),
      .first           (node_first),
      .sparse_node     (node_sparse),
      .dense_node      (node_dense)
  );

  assign buf_rd_en  = (state == ST_RUN_COPY) && (copy_row < copy_rows);
  assign new_tail   = (tail_count(node_count) != '0);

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
      .rd_extra(run_rd_extra[cur]),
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
    commit_idx = '0;
    commit_hit = '0;
    commit_old = '0;
    commit_new = '0;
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

  // Publish write contents
  always_comb begin
    node_t node;
    logic [RUN_AW-1:0] addr;
    node = lv_node[pub_level];
    addr = dense_run_addr(node, pub_idx);
    pub_addr = addr;
    pub_node = node;
    pub_node[SPARSE_RUN_LSB+int'(pub_idx[SPARSE_CNT_W-1:0])*RUN_W+:RUN_W] = pub_run;
  end

  assign pub_write = pub_req_q && alloc.publish_grant;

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

  // Drive the control port
  always_comb begin
    drv_level = cur;
    drv_node_en = 1'b0;
    drv_node_we = 1'b0;
    drv_node_addr = (cur == '0) ? root_addr : lv_index[cur];
    drv_node_wdata = new_node_q;
    drv_root_wdata = root_ext_q;
    drv_run_en = 1'b0;
    drv_run_we = 1'b0;
    drv_run_row = '0;
    drv_run_wmask = '0;
    drv_run_wdata = '0;
    unique case (state)
      ST_DFLT_READ, ST_NODE_READ: begin
        drv_node_en = 1'b1;
      end
      ST_DFLT_WRITE: begin
        drv_level = '0;
        drv_node_en = 1'b1;
        drv_node_we = 1'b1;
        drv_node_addr = root_addr;
        drv_node_wdata = lv_node[0];
      end
      ST_WALK_RUN_READ: begin
        drv_run_en  = !node_is_sparse(walk_node_q);
        drv_run_row = RUN_ROW_AW'(dense_run_addr(walk_node_q, walk_index) >> RUN_BANK_W);
      end
      ST_STREAM: begin
        drv_run_en  = lanes_rd_en;
        drv_run_row = lanes_rd_row;
      end
      ST_RUN_COPY: begin
        drv_run_en = cp2_valid;
        drv_run_we = 1'b1;
        drv_run_row = cp2_run_row;
        drv_run_wmask = cp2_mask;
        drv_run_wdata = cp2_data;
      end
      ST_NODE_WRITE: begin
        drv_node_en   = 1'b1;
        drv_node_we   = 1'b1;
        drv_node_addr = new_index_q;
      end
      ST_COVER_ROW: begin
        drv_run_en  = !node_is_sparse(lv_node[cur]);
        drv_run_row = cover_run_row;
      end
      ST_COVER_WRITE: begin
        if (node_is_sparse(lv_node[cur])) begin
          drv_node_en = (cover_write_mask != '0);
          drv_node_we = 1'b1;
          drv_node_wdata = cover_node_word;
        end else begin
          drv_run_en = (cover_write_mask != '0);
          drv_run_we = 1'b1;
          drv_run_row = cover_run_row;
          drv_run_wmask = cover_run_wmask;
          drv_run_wdata = cover_run_wdata;
        end
      end
      ST_COVER_READ: begin
        drv_node_en = 1'b1;
      end
      ST_PUBLISH: begin
        drv_level = pub_level;
        drv_node_addr = (pub_level == '0) ? root_addr : lv_index[pub_level];
        if (pub_kind == PUB_ROOT) begin
          drv_node_en = pub_write;
          drv_node_we = 1'b1;
          drv_node_wdata = pub_node_valid ? new_node_q : '0;
          drv_root_wdata.node_valid = pub_node_valid;
        end else if (node_is_sparse(lv_node[pub_level])) begin
          drv_node_en = pub_write;
          drv_node_we = 1'b1;
          drv_node_wdata = pub_node;
        end else begin
          drv_run_en = pub_write;
          drv_run_we = 1'b1;
          drv_run_row = RUN_ROW_AW'(pub_addr >> RUN_BANK_W);
          drv_run_wmask = RUN_BANKS'(1) << pub_addr[RUN_BANK_W-1:0];
          drv_run_wdata = {RUN_BANKS{pub_run}};
        end
      end
      default: begin
      end
    endcase
  end

  // Wait for the data of a single control read
  // The level is known only at run time, so the wait is loaded from its
  // latency when the read is presented. Row streams time themselves in
  // gr_build_lanes.
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_left <= '0;
    end else if (drv_node_en && !drv_node_we) begin
      rd_left <= node_rd_extra[drv_level];
    end else if (drv_run_en && !drv_run_we && (state != ST_STREAM)) begin
      rd_left <= run_rd_extra[drv_level];
    end else if (rd_left != '0) begin
      rd_left <= rd_left - 1'b1;
    end
  end

  assign rd_ready = (rd_left == '0);

  // Count down to the array update of the latest write
  // A publish and a completion wait for it, because the tables of other
  // levels can land their writes later than the parent's.
  always_comb begin
    wr_extra = '0;
    if (drv_node_en && drv_node_we) begin
      wr_extra = node_wr_extra[drv_level];
    end else if (drv_run_en && drv_run_we) begin
      wr_extra = run_wr_extra[drv_level];
    end
    wr_left_next = (wr_left != '0) ? wr_left - 1'b1 : '0;
    if (wr_extra > wr_left_next) begin
      wr_left_next = wr_extra;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_left <= '0;
    end else begin
      wr_left <= wr_left_next;
    end
  end

  assign wr_done = (wr_left == '0);

  // Control state
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      start_q <= 1'b0;
      pub_req_q <= 1'b0;
      abort_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      drain_count <= '0;
      retry_q <= 1'b0;
      tail_req_q <= 1'b0;
      cur <= '0;
      cover_q <= 1'b0;
      cover_seen_q <= 1'b0;
      cover_changed_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      if (drain_count != '0) begin
        drain_count <= drain_count - 1'b1;
      end

      unique case (state)
        // Accept a command
        ST_IDLE: begin
          if (cmd.cmd_valid && cmd.cmd_ready) begin
            cur <= '0;
            retry_q <= 1'b0;
            cpl_code_q <= ERR_NONE;
            cpl_no_change_q <= 1'b0;
            cpl_level_q <= '0;
            cover_q <= 1'b0;
            cover_seen_q <= 1'b0;
            cover_changed_q <= 1'b0;
            if (cmd.cmd_data.len == '0) begin
              state <= ST_DFLT_READ;
            end else begin
              start_q <= 1'b1;
              state   <= ST_NODE_READ;
            end
          end
        end

        // Change the VRF default
        ST_DFLT_READ: state <= ST_DFLT_DATA;
        ST_DFLT_DATA: begin
          if (rd_ready) begin
            if (!is_add && !root_rdata.dflt_valid) begin
              cpl_no_change_q <= 1'b1;
              cpl_valid_q <= 1'b1;
              state <= ST_CPL;
            end else begin
              state <= ST_DFLT_WRITE;
            end
          end
        end

        // Hold the next writes from the cycle in which the root entry is updated
        ST_DFLT_WRITE: begin
          drain_count <= DRAIN_W'(DRAIN_CYCLES + NODE_WR_LAT[0] - 1);
          cpl_valid_q <= 1'b1;
          state <= ST_CPL;
        end

        // Read a node on the path or below it
        ST_NODE_READ: state <= ST_NODE_DATA;
        ST_NODE_DATA: begin
          if (rd_ready) begin
            if (cur == '0 && !root_rdata.node_valid) begin
              walk_old_q <= run_leaf('0, '0);
              state <= (depth_q == '0) ? ST_NODE_INIT : ST_WALK_STEP;
            end else if (cur < depth_q) begin
              state <= ST_WALK_INDEX;
            end else begin
              state <= ST_NODE_INIT;
            end
          end
        end

        // Follow the path entry
        ST_WALK_INDEX: begin
          if (walk_wait_q) begin
            state <= ST_WALK_RUN_READ;
          end
        end
        ST_WALK_RUN_READ: begin
          if (node_is_sparse(walk_node_q)) begin
            walk_old_q <= sparse_run(walk_node_q, int'(walk_index[SPARSE_CNT_W-1:0]));
            state <= ST_WALK_STEP;
          end else begin
            state <= ST_WALK_RUN_DATA;
          end
        end
        ST_WALK_RUN_DATA: begin
          if (rd_ready) begin
            walk_old_q <= run_rdata[walk_bank_q];
            state <= ST_WALK_STEP;
          end
        end
        ST_WALK_STEP: begin
          if (walk_old_q.child) begin
            cur   <= cur + 1'b1;
            state <= ST_NODE_READ;
          end else if (!is_add) begin
            cpl_no_change_q <= 1'b1;
            cpl_valid_q <= 1'b1;
            state <= ST_CPL;
          end else begin
            cur   <= depth_q;
            state <= ST_NODE_INIT;
          end
        end

        // Stream one node
        ST_NODE_INIT: state <= ST_STREAM_START;
        ST_STREAM_START: state <= ST_STREAM;
        ST_STREAM: begin
          if (commit_en && commit_last) begin
            state <= ST_NODE_END;
          end
        end

        // Decide what the node becomes
        ST_NODE_END: begin
          if (!node_changed) begin
            state <= ST_RETURN;
          end else if (node_collapse) begin
            state <= ST_RETIRE_NODE;
          end else if (node_count > CNT_W'(SPARSE_RUNS)) begin
            tail_req_q <= 1'b0;
            state <= ST_RUN_REQ;
          end else begin
            state <= (cur == '0) ? ST_RETIRE_NODE : ST_NODE_REQ;
          end
        end

        // Allocate a run block or a node
        ST_RUN_REQ, ST_NODE_REQ: begin
          if (alloc_ack) begin
            if (alloc_ok && (state == ST_RUN_REQ) && !tail_req_q && new_tail) begin
              retry_q <= 1'b0;
              tail_req_q <= 1'b1;
            end else if (alloc_ok) begin
              retry_q <= 1'b0;
              state   <= (state == ST_RUN_REQ) ? ST_RUN_COPY : ST_NODE_WRITE;
            end else if (!retry_q && !alloc.limbo_empty) begin
              retry_q <= 1'b1;
              state   <= (state == ST_RUN_REQ) ? ST_RUN_WAIT : ST_NODE_WAIT;
            end else begin
              cpl_code_q  <= ERR_POOL_FULL;
              cpl_level_q <= cur;
              abort_q     <= 1'b1;
              state       <= ST_ABORT;
            end
          end
        end
        ST_RUN_WAIT, ST_NODE_WAIT: begin
          if (alloc.limbo_empty) begin
            state <= (state == ST_RUN_WAIT) ? ST_RUN_REQ : ST_NODE_REQ;
          end
        end
        ST_RUN_COPY: begin
          if (cp2_valid && ((ROW_W + 1)'(cp2_row) == copy_rows - 1'b1)) begin
            state <= (cur == '0) ? ST_RETIRE_NODE : ST_NODE_REQ;
          end
        end

        // Write the node word
        ST_NODE_WRITE: state <= ST_RETIRE_NODE;

        // Hand the replaced blocks to the allocator
        ST_RETIRE_NODE, ST_RETIRE_RUN, ST_RETIRE_TAIL: begin
          if (!retire_valid || alloc.retire_ready) begin
            unique case (state)
              ST_RETIRE_NODE: state <= ST_RETIRE_RUN;
              ST_RETIRE_RUN: state <= ST_RETIRE_TAIL;
              default: state <= ST_RETURN;
            endcase
          end
        end

        // Pass the result up
        ST_RETURN: begin
          if (res_kind == RES_SAME) begin
            cover_publish_q <= 1'b0;
            if (cover_q) begin
              state <= ST_COVER_START;
            end else begin
              cpl_no_change_q <= !is_add;
              cpl_valid_q <= 1'b1;
              state <= ST_CPL;
            end
          end else if ((cur == '0) ||
                       (res_run.child && !lv_virtual[cur-1'b1] && lv_path_old[cur-1'b1].child)) begin
            cover_publish_q <= 1'b1;
            state <= cover_q ? ST_COVER_START : ST_PUBLISH;
          end else begin
            cur   <= cur - 1'b1;
            state <= ST_NODE_INIT;
          end
        end

        // Rewrite the covered descendants in place
        // The shadow path is complete here, so nothing can fail from now on.
        // Every write still waits out the hold after a default write.
        ST_COVER_START: begin
          if (drain_count == '0) begin
            cur   <= depth_q;
            state <= ST_COVER_ROW;
          end
        end
        ST_COVER_ROW: state <= ST_COVER_DATA;
        ST_COVER_DATA: begin
          if (rd_ready) begin
            state <= ST_COVER_WRITE;
          end
        end
        ST_COVER_WRITE: begin
          if (cover_write_mask != '0) begin
            cover_changed_q <= 1'b1;
          end
          state <= (cover_pending[cur] == '0 && cover_more) ? ST_COVER_ROW : ST_COVER_NEXT;
        end
        ST_COVER_NEXT: begin
          if (cover_pending[cur] != '0) begin
            cur   <= cur + 1'b1;
            state <= ST_COVER_READ;
          end else if (cover_more) begin
            state <= ST_COVER_ROW;
          end else if (cur != depth_q) begin
            cur <= cur - 1'b1;
          end else if (cover_publish_q) begin
            state <= ST_PUBLISH;
          end else begin
            cpl_no_change_q <= !is_add && !cover_changed_q;
            cpl_valid_q <= 1'b1;
            state <= ST_CPL;
          end
        end
        ST_COVER_READ: state <= ST_COVER_NODE;
        ST_COVER_NODE: begin
          if (rd_ready) begin
            state <= ST_COVER_COUNT;
          end
        end
        ST_COVER_COUNT: begin
          if (walk_wait_q) begin
            state <= ST_COVER_LAST;
          end
        end
        ST_COVER_LAST: state <= ST_COVER_ROW;

        // Make the new subtree visible
        ST_PUBLISH: begin
          if (pub_req_q) begin
            if (alloc.publish_grant) begin
              pub_req_q <= 1'b0;
              cpl_valid_q <= 1'b1;
              state <= ST_CPL;
            end
          end else if ((drain_count == '0) && wr_done) begin
            pub_req_q <= 1'b1;
          end
        end

        // Roll back and fail
        ST_ABORT: begin
          if (alloc.abort_done) begin
            abort_q <= 1'b0;
            cpl_valid_q <= 1'b1;
            state <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (cmd.cpl_valid && cmd.cpl_ready) begin
            cpl_valid_q <= 1'b0;
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      if (cover_note) begin
        cover_seen_q <= 1'b1;
        if (cover_child_hit) begin
          cover_q <= 1'b1;
        end
      end
    end
  end

  // Command fields and completion defaults
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && cmd.cmd_valid && cmd.cmd_ready) begin
      cmd_opcode <= cmd.cmd_data.opcode;
      cmd_tag <= cmd.cmd_data.tag;
      cmd_vrf <= cmd.cmd_data.vrf;
      cmd_family <= cmd.cmd_data.family;
      cmd_len <= cmd.cmd_data.len;
      cmd_target <= cmd.cmd_data.target;
      cmd_cover_len <= cmd.cmd_data.cover_len;
      depth_q <= LEVEL_W'((cmd.cmd_data.len - 1'b1) >> STRIDE_SHIFT);
      range_mask_q <= {STRIDE{1'b1}} << (STRIDE'(~cmd.cmd_data.len + 1'b1) & STRIDE'(STRIDE - 1));
      for (int level = 0; level < LEVELS; level++) begin
        key_byte_q[level] <= level_slice(cmd.cmd_data.prefix, cmd.cmd_data.family, level);
      end
    end
  end

  // Path capture
  always_ff @(posedge clk) begin
    walk_wait_q <= ((state == ST_WALK_INDEX) || (state == ST_COVER_COUNT)) && !walk_wait_q;
    if (state == ST_WALK_RUN_READ) begin
      walk_index_q <= walk_index;
      walk_bank_q  <= RUN_BANK_W'(dense_run_addr(walk_node_q, walk_index));
    end

    unique case (state)
      ST_DFLT_DATA: begin
        if (rd_ready) begin
          lv_node[0] <= node_rdata_all[0];
          root_ext_q <= root_rdata;
          if (is_add) begin
            root_ext_q.dflt_valid  <= 1'b1;
            root_ext_q.dflt_target <= cmd_target;
          end else begin
            root_ext_q.dflt_valid  <= 1'b0;
            root_ext_q.dflt_target <= '0;
          end
        end
      end
      ST_NODE_DATA: begin
        if (rd_ready) begin
          lv_node[cur] <= node_rdata;
          walk_node_q <= node_rdata;
          walk_entry_q <= key_byte_q[cur];
          lv_virtual[cur] <= 1'b0;
          if (cur == '0) begin
            root_ext_q <= root_rdata;
            lv_virtual[0] <= !root_rdata.node_valid;
            lv_fill[0] <= run_leaf('0, '0);
          end
        end
      end
      ST_COVER_NODE: begin
        if (rd_ready) begin
          lv_node[cur] <= node_rdata;
          walk_node_q <= node_rdata;
          walk_entry_q <= '1;
        end
      end
      ST_COVER_NEXT: begin
        if (cover_pending[cur] != '0) begin
          lv_index[cur+1'b1] <= run_as_child(cover_words[cur][cover_pick]);
        end
      end
      ST_WALK_STEP: begin
        lv_path_idx[cur] <= walk_index_q;
        lv_path_old[cur] <= walk_old_q;
        if (walk_old_q.child && cur != LEVEL_W'(LEVELS - 1)) begin
          lv_index[cur+1'b1] <= run_as_child(walk_old_q);
        end
        for (int level = 0; level < LEVELS; level++) begin
          if (LEVEL_W'(level) > cur && LEVEL_W'(level) <= depth_q && !walk_old_q.child) begin
            lv_virtual[level] <= 1'b1;
            lv_fill[level] <= walk_old_q;
          end
        end
      end
      default: begin
      end
    endcase
  end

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

  // Result, new node and publish setup
  always_ff @(posedge clk) begin
    unique case (state)
      ST_NODE_END: begin
        res_kind <= RES_SAME;
        new_node_q <= node_sparse;
        tail_base_q <= '0;
        if (node_changed) begin
          res_kind <= (cur == '0 && !node_collapse) ? RES_ROOT : RES_RUN;
          res_run  <= node_first;
        end
      end
      ST_RUN_REQ: begin
        if (alloc.run_ack && alloc.run_ok) begin
          if (tail_req_q) begin
            tail_base_q <= alloc.run_base;
          end else begin
            head_base_q <= alloc.run_base;
          end
        end
      end
      ST_RUN_COPY: begin
        new_node_q <= node_dense;
      end
      ST_NODE_REQ: begin
        if (alloc.node_ack && alloc.node_ok) begin
          new_index_q <= alloc.node_index;
        end
      end
      ST_NODE_WRITE: begin
        res_run <= run_child(new_index_q);
      end
      ST_RETURN: begin
        pub_kind  <= PUB_INPLACE;
        pub_level <= cur - 1'b1;
        pub_idx   <= lv_path_idx[cur-1'b1];
        pub_run   <= res_run;
        sub_run   <= res_run;
        if (cur == '0) begin
          pub_kind <= PUB_ROOT;
          pub_level <= '0;
          pub_node_valid <= (res_kind == RES_ROOT);
        end
      end
      default: begin
      end
    endcase
  end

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

  // Move each run to its bank in the target row
  always_comb begin
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      copy_lane_mask[lane] = ({1'b0, cp1_row, RUN_BANK_W'(lane)} < node_count);
    end
    run_row_swap(dense_run_swap(new_node_q, cp1_row), copy_lane_mask, buf_rdata, copy_bank_mask,
                 copy_bank_data);
  end

  // Copy the buffered runs to the head and tail blocks
  always_ff @(posedge clk) begin
    if (state != ST_RUN_COPY) begin
      copy_row  <= '0;
      copy_rows <= (ROW_W + 1)'((node_count + CNT_W'(RUN_BANKS - 1)) >> RUN_BANK_W);
      cp1_valid <= 1'b0;
      cp2_valid <= 1'b0;
    end else begin
      if (buf_rd_en) begin
        copy_row <= copy_row + 1'b1;
      end
      cp1_valid <= buf_rd_en;
      cp1_row   <= copy_row[ROW_W-1:0];
      cp2_valid <= cp1_valid;
      cp2_row   <= cp1_row;
      cp2_run_row <= dense_run_row(new_node_q, cp1_row);

      cp2_mask <= copy_bank_mask;
      cp2_data <= copy_bank_data;
    end
  end

endmodule
