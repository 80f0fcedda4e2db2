// Route rebuilder path walk

module gr_build_walk
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                      clk,
    input  state_e                    state,
    input  logic      [  LEVEL_W-1:0] cur,
    input  logic      [  LEVEL_W-1:0] depth_q,
    input  logic                      is_add,
    input  target_t                   cmd_target,
    input  logic      [   STRIDE-1:0] key_byte_q       [LEVELS],
    input  logic                      rd_ready,
    input  node_t                     node_rdata,
    input  node_t                     root_node_rdata,
    input  root_ext_t                 root_rdata,
    input  run_t      [RUN_BANKS-1:0] run_rdata,
    input  logic                      cover_descend,
    input  logic      [  NODE_AW-1:0] cover_child_index,
    output node_t                     walk_node_q,
    output logic      [   STRIDE-1:0] walk_index,
    output logic                      walk_old_child,
    output logic                      walk_wait_q,
    output root_ext_t                 root_ext_q,
    output node_t                     lv_node          [LEVELS],
    output logic      [  NODE_AW-1:0] lv_index         [LEVELS],
    output logic      [   LEVELS-1:0] lv_virtual,
    output run_t                      lv_fill          [LEVELS],
    output logic      [   STRIDE-1:0] lv_path_idx      [LEVELS],
    output logic      [   LEVELS-1:0] lv_path_child
);

  logic [STRIDE-1:0] walk_entry_q;
  logic [STRIDE-1:0] walk_index_q;
  logic [RUN_BANK_W-1:0] walk_bank_q;
  run_t walk_old_q;

  assign walk_old_child = walk_old_q.child;

  // Find the run index of the path entry
  gr_build_index u_index (
      .clk  (clk),
      .node (walk_node_q),
      .entry(walk_entry_q),
      .index(walk_index)
  );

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
          lv_node[0] <= root_node_rdata;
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
            if (!root_rdata.node_valid) begin
              walk_old_q <= run_leaf('0, '0);
            end
            lv_virtual[0] <= !root_rdata.node_valid;
            lv_fill[0] <= run_leaf('0, '0);
          end
        end
      end
      ST_WALK_RUN_READ: begin
        if (node_is_sparse(walk_node_q)) begin
          walk_old_q <= sparse_run(walk_node_q, int'(walk_index[SPARSE_CNT_W-1:0]));
        end
      end
      ST_WALK_RUN_DATA: begin
        if (rd_ready) begin
          walk_old_q <= run_rdata[walk_bank_q];
        end
      end
      ST_COVER_NODE: begin
        if (rd_ready) begin
          lv_node[cur] <= node_rdata;
          walk_node_q  <= node_rdata;
          walk_entry_q <= '1;
        end
      end
      ST_COVER_NEXT: begin
        if (cover_descend) begin
          lv_index[cur+1'b1] <= cover_child_index;
        end
      end
      ST_WALK_STEP: begin
        lv_path_idx[cur]   <= walk_index_q;
        lv_path_child[cur] <= walk_old_q.child;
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

endmodule
