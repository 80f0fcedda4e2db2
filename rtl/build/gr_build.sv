// Route rebuilder

module gr_build
  import gr_pkg::*;
  import gr_build_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic                clk,
    input logic [RESETS-1:0]   rst,
          gr_cmd_if.engine     cmd,
          gr_pool_ctl_if.build ctl  [LEVELS],
          gr_alloc_if.build    alloc,
          gr_csr_if.build      csr
);

  // Command state
  state_e                                    state;
  logic                                      cmd_family;
  logic      [     LEN_W-1:0]                cmd_len;
  target_t                                   cmd_target;
  logic                                      is_add;
  logic      [   LEVEL_W-1:0]                depth_q;
  logic      [    STRIDE-1:0]                range_mask_q;
  logic      [    STRIDE-1:0]                key_byte_q        [LEVELS];
  logic      [   LEVEL_W-1:0]                cur;
  logic      [   NODE_AW-1:0]                root_addr;
  run_t                                      add_run;
  run_t                                      cover_run;

  // Path walk
  node_t                                     lv_node           [LEVELS];
  logic      [   NODE_AW-1:0]                lv_index          [LEVELS];
  logic      [    LEVELS-1:0]                lv_virtual;
  run_t                                      lv_fill           [LEVELS];
  logic      [    STRIDE-1:0]                lv_path_idx       [LEVELS];
  logic      [    LEVELS-1:0]                lv_path_child;
  root_ext_t                                 root_ext_q;
  node_t                                     walk_node_q;
  logic      [    STRIDE-1:0]                walk_index;
  logic                                      walk_wait_q;
  logic                                      walk_old_child;

  // Node stream
  logic                                      lanes_rd_en;
  logic      [RUN_ROW_AW-1:0]                lanes_rd_row;
  logic                                      commit_en;
  logic                                      commit_last;
  logic      [     CNT_W-1:0]                node_count;
  logic                                      node_changed;
  logic      [     CNT_W-1:0]                node_old_count;
  run_t                                      node_first;
  node_t                                     node_sparse;
  node_t                                     node_dense;
  logic                                      node_collapse;
  logic                                      cover_note;
  logic      [    STRIDE-1:0]                cover_first;
  logic      [    STRIDE-1:0]                cover_final;
  logic                                      cover_child_hit;

  // Covered descendants
  logic                                      cover_seen_q;
  logic      [ RUN_BANKS-1:0]                cover_write_mask;
  logic                                      cover_descend;
  logic      [   NODE_AW-1:0]                cover_child_index;
  logic                                      cover_more;
  logic      [RUN_ROW_AW-1:0]                cover_run_row;
  node_t                                     cover_node_word;
  logic      [ RUN_BANKS-1:0]                cover_run_wmask;
  run_t      [ RUN_BANKS-1:0]                cover_run_wdata;

  // Shadow path
  result_e                                   res_kind;
  logic                                      res_child;
  run_t                                      sub_run;
  node_t                                     new_node_q;
  logic      [   NODE_AW-1:0]                new_index_q;
  logic      [    RUN_AW-1:0]                head_base_q;
  logic      [    RUN_AW-1:0]                tail_base_q;
  logic                                      tail_req_q;
  logic                                      new_tail;
  logic      [       ROW_W:0]                copy_rows;
  logic                                      cp2_valid;
  logic      [     ROW_W-1:0]                cp2_row;
  logic      [RUN_ROW_AW-1:0]                cp2_run_row;
  logic      [ RUN_BANKS-1:0]                cp2_mask;
  run_t      [ RUN_BANKS-1:0]                cp2_data;
  run_t      [ RUN_BANKS-1:0]                buf_rdata;
  logic                                      buf_rd_en;
  logic      [     ROW_W-1:0]                buf_rd_row;

  // Publish
  publish_e                                  pub_kind;
  logic      [   LEVEL_W-1:0]                pub_level;
  run_t                                      pub_run;
  logic                                      pub_node_valid;
  logic                                      pub_req_q;
  logic                                      pub_write;
  node_t                                     pub_node;
  logic      [    RUN_AW-1:0]                pub_addr;

  // Allocator outputs
  logic                                      start_q;
  logic                                      abort_q;
  logic                                      retire_valid;
  blk_t                                      retire_blk;

  // Control port, before the per-level fan-out
  logic      [   LEVEL_W-1:0]                drv_level;
  logic                                      drv_node_en;
  logic                                      drv_node_we;
  logic      [   NODE_AW-1:0]                drv_node_addr;
  node_t                                     drv_node_wdata;
  root_ext_t                                 drv_root_wdata;
  logic                                      drv_run_en;
  logic                                      drv_run_we;
  logic      [RUN_ROW_AW-1:0]                drv_run_row;
  logic      [ RUN_BANKS-1:0]                drv_run_wmask;
  run_t      [ RUN_BANKS-1:0]                drv_run_wdata;
  node_t     [    LEVELS-1:0]                node_rdata_all;
  root_ext_t                                 root_rdata;
  run_t      [    LEVELS-1:0][RUN_BANKS-1:0] run_rdata_all;
  node_t                                     node_rdata;
  run_t      [ RUN_BANKS-1:0]                run_rdata;

  // Control port timing
  logic      [     LAT_W-1:0]                stream_rd_extra;
  logic                                      rd_ready;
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
  end

  assign node_rdata = node_rdata_all[cur];
  assign root_rdata = ctl[0].root_rdata;
  assign run_rdata = run_rdata_all[cur];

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

  // Sequence the command
  gr_build_ctrl u_ctrl (
      .clk                (clk),
      .rst                (rst[0]),
      .cmd                (cmd),
      .init_done          (csr.init_done),
      .alloc_node_ack     (alloc.node_ack),
      .alloc_node_ok      (alloc.node_ok),
      .alloc_run_ack      (alloc.run_ack),
      .alloc_run_ok       (alloc.run_ok),
      .alloc_retire_ready (alloc.retire_ready),
      .alloc_publish_grant(alloc.publish_grant),
      .alloc_abort_done   (alloc.abort_done),
      .alloc_limbo_empty  (alloc.limbo_empty),
      .rd_ready           (rd_ready),
      .wr_done            (wr_done),
      .root_node_valid    (root_rdata.node_valid),
      .root_dflt_valid    (root_rdata.dflt_valid),
      .walk_node_q        (walk_node_q),
      .walk_old_child     (walk_old_child),
      .walk_wait_q        (walk_wait_q),
      .lv_virtual         (lv_virtual),
      .lv_path_child      (lv_path_child),
      .commit_en          (commit_en),
      .commit_last        (commit_last),
      .node_count         (node_count),
      .node_changed       (node_changed),
      .node_collapse      (node_collapse),
      .new_tail           (new_tail),
      .cp2_valid          (cp2_valid),
      .cp2_row            (cp2_row),
      .copy_rows          (copy_rows),
      .retire_valid       (retire_valid),
      .res_kind           (res_kind),
      .res_child          (res_child),
      .cover_write_mask   (cover_write_mask),
      .cover_descend      (cover_descend),
      .cover_more         (cover_more),
      .cover_note         (cover_note),
      .cover_child_hit    (cover_child_hit),
      .state              (state),
      .cur                (cur),
      .cmd_family         (cmd_family),
      .cmd_len            (cmd_len),
      .cmd_target         (cmd_target),
      .is_add             (is_add),
      .depth_q            (depth_q),
      .range_mask_q       (range_mask_q),
      .key_byte_q         (key_byte_q),
      .root_addr          (root_addr),
      .add_run            (add_run),
      .cover_run          (cover_run),
      .start_q            (start_q),
      .tail_req_q         (tail_req_q),
      .pub_req_q          (pub_req_q),
      .abort_q            (abort_q),
      .cover_seen_q       (cover_seen_q)
  );

  // Walk the path to the depth node
  gr_build_walk u_walk (
      .clk              (clk),
      .state            (state),
      .cur              (cur),
      .depth_q          (depth_q),
      .is_add           (is_add),
      .cmd_target       (cmd_target),
      .key_byte_q       (key_byte_q),
      .rd_ready         (rd_ready),
      .node_rdata       (node_rdata),
      .root_node_rdata  (node_rdata_all[0]),
      .root_rdata       (root_rdata),
      .run_rdata        (run_rdata),
      .cover_descend    (cover_descend),
      .cover_child_index(cover_child_index),
      .walk_node_q      (walk_node_q),
      .walk_index       (walk_index),
      .walk_old_child   (walk_old_child),
      .walk_wait_q      (walk_wait_q),
      .root_ext_q       (root_ext_q),
      .lv_node          (lv_node),
      .lv_index         (lv_index),
      .lv_virtual       (lv_virtual),
      .lv_fill          (lv_fill),
      .lv_path_idx      (lv_path_idx),
      .lv_path_child    (lv_path_child)
  );

  // Stream one node through the change
  gr_build_stream u_stream (
      .clk            (clk),
      .rst            (rst[1%RESETS]),
      .state          (state),
      .cur            (cur),
      .depth_q        (depth_q),
      .is_add         (is_add),
      .cmd_len        (cmd_len),
      .add_run        (add_run),
      .cover_run      (cover_run),
      .key_byte_q     (key_byte_q),
      .range_mask_q   (range_mask_q),
      .lv_node        (lv_node),
      .lv_virtual     (lv_virtual),
      .lv_fill        (lv_fill),
      .run_rd_extra   (stream_rd_extra),
      .run_rdata      (run_rdata),
      .sub_run        (sub_run),
      .head_base_q    (head_base_q),
      .tail_base_q    (tail_base_q),
      .buf_rd_en      (buf_rd_en),
      .buf_rd_row     (buf_rd_row),
      .buf_rdata      (buf_rdata),
      .lanes_rd_en    (lanes_rd_en),
      .lanes_rd_row   (lanes_rd_row),
      .commit_en      (commit_en),
      .commit_last    (commit_last),
      .node_count     (node_count),
      .node_changed   (node_changed),
      .node_old_count (node_old_count),
      .node_first     (node_first),
      .node_sparse    (node_sparse),
      .node_dense     (node_dense),
      .node_collapse  (node_collapse),
      .cover_note     (cover_note),
      .cover_first    (cover_first),
      .cover_final    (cover_final),
      .cover_child_hit(cover_child_hit)
  );

  // Allocate and write the shadow path
  gr_build_shadow u_shadow (
      .clk           (clk),
      .state         (state),
      .cur           (cur),
      .lv_node       (lv_node),
      .lv_index      (lv_index),
      .lv_virtual    (lv_virtual),
      .lv_path_idx   (lv_path_idx),
      .node_count    (node_count),
      .node_changed  (node_changed),
      .node_old_count(node_old_count),
      .node_first    (node_first),
      .node_sparse   (node_sparse),
      .node_dense    (node_dense),
      .node_collapse (node_collapse),
      .tail_req_q    (tail_req_q),
      .node_ack      (alloc.node_ack),
      .node_ok       (alloc.node_ok),
      .node_index    (alloc.node_index),
      .run_ack       (alloc.run_ack),
      .run_ok        (alloc.run_ok),
      .run_base      (alloc.run_base),
      .buf_rdata     (buf_rdata),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_row    (buf_rd_row),
      .new_tail      (new_tail),
      .res_kind      (res_kind),
      .res_child     (res_child),
      .sub_run       (sub_run),
      .new_node_q    (new_node_q),
      .new_index_q   (new_index_q),
      .head_base_q   (head_base_q),
      .tail_base_q   (tail_base_q),
      .copy_rows     (copy_rows),
      .cp2_valid     (cp2_valid),
      .cp2_row       (cp2_row),
      .cp2_run_row   (cp2_run_row),
      .cp2_mask      (cp2_mask),
      .cp2_data      (cp2_data),
      .retire_valid  (retire_valid),
      .retire_blk    (retire_blk),
      .pub_kind      (pub_kind),
      .pub_level     (pub_level),
      .pub_run       (pub_run),
      .pub_node_valid(pub_node_valid),
      .pub_node      (pub_node),
      .pub_addr      (pub_addr)
  );

  assign pub_write = pub_req_q && alloc.publish_grant;

  // Rewrite the covered descendants in place
  gr_build_cover u_cover (
      .clk              (clk),
      .state            (state),
      .cur              (cur),
      .depth_q          (depth_q),
      .is_add           (is_add),
      .cmd_len          (cmd_len),
      .cmd_family       (cmd_family),
      .add_run          (add_run),
      .cover_run        (cover_run),
      .rd_ready         (rd_ready),
      .run_rdata        (run_rdata),
      .lv_node          (lv_node),
      .walk_index       (walk_index),
      .cover_note       (cover_note),
      .cover_seen_q     (cover_seen_q),
      .cover_first      (cover_first),
      .cover_final      (cover_final),
      .cover_write_mask (cover_write_mask),
      .cover_descend    (cover_descend),
      .cover_child_index(cover_child_index),
      .cover_more       (cover_more),
      .cover_run_row    (cover_run_row),
      .cover_node_word  (cover_node_word),
      .cover_run_wmask  (cover_run_wmask),
      .cover_run_wdata  (cover_run_wdata)
  );

  // Drive the control port and time its reads and writes
  gr_build_port u_port (
      .clk             (clk),
      .rst             (rst[1%RESETS]),
      .state           (state),
      .cur             (cur),
      .root_addr       (root_addr),
      .root_ext_q      (root_ext_q),
      .lv_node         (lv_node),
      .lv_index        (lv_index),
      .walk_node_q     (walk_node_q),
      .walk_index      (walk_index),
      .lanes_rd_en     (lanes_rd_en),
      .lanes_rd_row    (lanes_rd_row),
      .new_node_q      (new_node_q),
      .new_index_q     (new_index_q),
      .cp2_valid       (cp2_valid),
      .cp2_run_row     (cp2_run_row),
      .cp2_mask        (cp2_mask),
      .cp2_data        (cp2_data),
      .cover_write_mask(cover_write_mask),
      .cover_run_row   (cover_run_row),
      .cover_node_word (cover_node_word),
      .cover_run_wmask (cover_run_wmask),
      .cover_run_wdata (cover_run_wdata),
      .pub_kind        (pub_kind),
      .pub_level       (pub_level),
      .pub_write       (pub_write),
      .pub_node_valid  (pub_node_valid),
      .pub_node        (pub_node),
      .pub_addr        (pub_addr),
      .pub_run         (pub_run),
      .drv_level       (drv_level),
      .drv_node_en     (drv_node_en),
      .drv_node_we     (drv_node_we),
      .drv_node_addr   (drv_node_addr),
      .drv_node_wdata  (drv_node_wdata),
      .drv_root_wdata  (drv_root_wdata),
      .drv_run_en      (drv_run_en),
      .drv_run_we      (drv_run_we),
      .drv_run_row     (drv_run_row),
      .drv_run_wmask   (drv_run_wmask),
      .drv_run_wdata   (drv_run_wdata),
      .stream_rd_extra (stream_rd_extra),
      .rd_ready        (rd_ready),
      .wr_done         (wr_done)
  );

endmodule
