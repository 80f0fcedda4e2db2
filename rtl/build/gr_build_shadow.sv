// Route rebuilder shadow path

module gr_build_shadow
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                      clk,
    input  state_e                    state,
    input  logic     [   LEVEL_W-1:0] cur,
    input  node_t                     lv_node       [LEVELS],
    input  logic     [   NODE_AW-1:0] lv_index      [LEVELS],
    input  logic     [    LEVELS-1:0] lv_virtual,
    input  logic     [    STRIDE-1:0] lv_path_idx   [LEVELS],
    input  logic     [     CNT_W-1:0] node_count,
    input  logic                      node_changed,
    input  logic     [     CNT_W-1:0] node_old_count,
    input  run_t                      node_first,
    input  node_t                     node_sparse,
    input  node_t                     node_dense,
    input  logic                      node_collapse,
    input  logic                      tail_req_q,
    input  logic                      node_ack,
    input  logic                      node_ok,
    input  logic     [   NODE_AW-1:0] node_index,
    input  logic                      run_ack,
    input  logic                      run_ok,
    input  logic     [    RUN_AW-1:0] run_base,
    input  run_t     [ RUN_BANKS-1:0] buf_rdata,
    output logic                      buf_rd_en,
    output logic     [     ROW_W-1:0] buf_rd_row,
    output logic                      new_tail,
    output result_e                   res_kind,
    output logic                      res_child,
    output run_t                      sub_run,
    output node_t                     new_node_q,
    output logic     [   NODE_AW-1:0] new_index_q,
    output logic     [    RUN_AW-1:0] head_base_q,
    output logic     [    RUN_AW-1:0] tail_base_q,
    output logic     [       ROW_W:0] copy_rows,
    output logic                      cp2_valid,
    output logic     [     ROW_W-1:0] cp2_row,
    output logic     [RUN_ROW_AW-1:0] cp2_run_row,
    output logic     [ RUN_BANKS-1:0] cp2_mask,
    output run_t     [ RUN_BANKS-1:0] cp2_data,
    output logic                      retire_valid,
    output blk_t                      retire_blk,
    output publish_e                  pub_kind,
    output logic     [   LEVEL_W-1:0] pub_level,
    output run_t                      pub_run,
    output logic                      pub_node_valid,
    output node_t                     pub_node,
    output logic     [    RUN_AW-1:0] pub_addr
);

  run_t                 res_run;
  logic [   STRIDE-1:0] pub_idx;
  logic [      ROW_W:0] copy_row;
  logic                 cp1_valid;
  logic [    ROW_W-1:0] cp1_row;
  logic [RUN_BANKS-1:0] copy_lane_mask;
  logic [RUN_BANKS-1:0] copy_bank_mask;
  run_t [RUN_BANKS-1:0] copy_bank_data;
  logic [    CNT_W-1:0] old_head;
  logic [    CNT_W-1:0] old_tail;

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
        if (run_ack && run_ok) begin
          if (tail_req_q) begin
            tail_base_q <= run_base;
          end else begin
            head_base_q <= run_base;
          end
        end
      end
      ST_RUN_COPY: begin
        new_node_q <= node_dense;
      end
      ST_NODE_REQ: begin
        if (node_ack && node_ok) begin
          new_index_q <= node_index;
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

  assign res_child = res_run.child;

  // Runs of the replaced head and tail blocks
  assign old_head  = CNT_W'(1) << dense_order(lv_node[cur]);
  assign old_tail  = node_old_count - old_head;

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

  assign buf_rd_en  = (state == ST_RUN_COPY) && (copy_row < copy_rows);
  assign buf_rd_row = copy_row[ROW_W-1:0];
  assign new_tail   = (tail_count(node_count) != '0);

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
      cp1_row <= copy_row[ROW_W-1:0];
      cp2_valid <= cp1_valid;
      cp2_row <= cp1_row;
      cp2_run_row <= dense_run_row(new_node_q, cp1_row);

      cp2_mask <= copy_bank_mask;
      cp2_data <= copy_bank_data;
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

endmodule
