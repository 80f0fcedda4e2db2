// Route rebuilder control

module gr_build_ctrl
  import gr_pkg::*;
  import gr_build_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst,
           gr_cmd_if.engine                 cmd,
    input  logic                            init_done,
    input  logic                            alloc_node_ack,
    input  logic                            alloc_node_ok,
    input  logic                            alloc_run_ack,
    input  logic                            alloc_run_ok,
    input  logic                            alloc_retire_ready,
    input  logic                            alloc_publish_grant,
    input  logic                            alloc_abort_done,
    input  logic                            alloc_limbo_empty,
    input  logic                            rd_ready,
    input  logic                            wr_done,
    input  logic                            root_node_valid,
    input  logic                            root_dflt_valid,
    input  node_t                           walk_node_q,
    input  logic                            walk_old_child,
    input  logic                            walk_wait_q,
    input  logic            [   LEVELS-1:0] lv_virtual,
    input  logic            [   LEVELS-1:0] lv_path_child,
    input  logic                            commit_en,
    input  logic                            commit_last,
    input  logic            [    CNT_W-1:0] node_count,
    input  logic                            node_changed,
    input  logic                            node_collapse,
    input  logic                            new_tail,
    input  logic                            cp2_valid,
    input  logic            [    ROW_W-1:0] cp2_row,
    input  logic            [      ROW_W:0] copy_rows,
    input  logic                            retire_valid,
    input  result_e                         res_kind,
    input  logic                            res_child,
    input  logic            [RUN_BANKS-1:0] cover_write_mask,
    input  logic                            cover_descend,
    input  logic                            cover_more,
    input  logic                            cover_note,
    input  logic                            cover_child_hit,
    output state_e                          state,
    output logic            [  LEVEL_W-1:0] cur,
    output logic                            cmd_family,
    output logic            [    LEN_W-1:0] cmd_len,
    output target_t                         cmd_target,
    output logic                            is_add,
    output logic            [  LEVEL_W-1:0] depth_q,
    output logic            [   STRIDE-1:0] range_mask_q,
    output logic            [   STRIDE-1:0] key_byte_q         [LEVELS],
    output logic            [  NODE_AW-1:0] root_addr,
    output run_t                            add_run,
    output run_t                            cover_run,
    output logic                            start_q,
    output logic                            tail_req_q,
    output logic                            pub_req_q,
    output logic                            abort_q,
    output logic                            cover_seen_q
);

  // Command state
  opcode_e               cmd_opcode;
  logic    [  TAG_W-1:0] cmd_tag;
  logic    [  VRF_W-1:0] cmd_vrf;
  logic    [  LEN_W-1:0] cmd_cover_len;
  logic    [DRAIN_W-1:0] drain_count;
  logic                  retry_q;
  logic                  alloc_ack;
  logic                  alloc_ok;

  // Covered descendants
  logic                  cover_q;
  logic                  cover_publish_q;
  logic                  cover_changed_q;

  // Completion
  error_e                cpl_code_q;
  logic                  cpl_no_change_q;
  logic    [LEVEL_W-1:0] cpl_level_q;
  logic                  cpl_valid_q;

  // Decode the command
  assign is_add = (cmd_opcode == OP_ROUTE_ADD);
  assign root_addr = NODE_AW'({cmd_family, cmd_vrf});
  assign add_run = run_leaf(cmd_len, cmd_target);
  assign cover_run = (cmd_cover_len == '0) ? run_leaf('0, '0) : run_leaf(cmd_cover_len, cmd_target);

  // Command handshakes
  assign cmd.cmd_ready = (state == ST_IDLE) && init_done && !rst;
  assign cmd.cpl_valid = cpl_valid_q && wr_done;
  always_comb begin
    cmd.cpl_data = '0;
    cmd.cpl_data.tag = cmd_tag;
    cmd.cpl_data.opcode = cmd_opcode;
    cmd.cpl_data.code = cpl_code_q;
    cmd.cpl_data.no_change = cpl_no_change_q;
    cmd.cpl_data.level = 4'(cpl_level_q);
  end

  // Answer of the allocation request in flight
  assign alloc_ack = (state == ST_RUN_REQ) ? alloc_run_ack : alloc_node_ack;
  assign alloc_ok  = (state == ST_RUN_REQ) ? alloc_run_ok : alloc_node_ok;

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
            if (!is_add && !root_dflt_valid) begin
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
            if (cur == '0 && !root_node_valid) begin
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
            state <= ST_WALK_STEP;
          end else begin
            state <= ST_WALK_RUN_DATA;
          end
        end
        ST_WALK_RUN_DATA: begin
          if (rd_ready) begin
            state <= ST_WALK_STEP;
          end
        end
        ST_WALK_STEP: begin
          if (walk_old_child) begin
            cur   <= cur + 1'b1;
            state <= ST_NODE_READ;
          end else if (!is_add) begin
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
            end else if (!retry_q && !alloc_limbo_empty) begin
              retry_q <= 1'b1;
              state   <= (state == ST_RUN_REQ) ? ST_RUN_WAIT : ST_NODE_WAIT;
            end else begin
              abort_q <= 1'b1;
              state   <= ST_ABORT;
            end
          end
        end
        ST_RUN_WAIT, ST_NODE_WAIT: begin
          if (alloc_limbo_empty) begin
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
          if (!retire_valid || alloc_retire_ready) begin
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
            if (cover_q) begin
              state <= ST_COVER_START;
            end else begin
              cpl_valid_q <= 1'b1;
              state <= ST_CPL;
            end
          end else if ((cur == '0) ||
                       (res_child && !lv_virtual[cur-1'b1] && lv_path_child[cur-1'b1])) begin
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
        ST_COVER_ROW:  state <= ST_COVER_DATA;
        ST_COVER_DATA: begin
          if (rd_ready) begin
            state <= ST_COVER_WRITE;
          end
        end
        ST_COVER_WRITE: begin
          if (cover_write_mask != '0) begin
            cover_changed_q <= 1'b1;
          end
          state <= (!cover_descend && cover_more) ? ST_COVER_ROW : ST_COVER_NEXT;
        end
        ST_COVER_NEXT: begin
          if (cover_descend) begin
            cur   <= cur + 1'b1;
            state <= ST_COVER_READ;
          end else if (cover_more) begin
            state <= ST_COVER_ROW;
          end else if (cur != depth_q) begin
            cur <= cur - 1'b1;
          end else if (cover_publish_q) begin
            state <= ST_PUBLISH;
          end else begin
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
            if (alloc_publish_grant) begin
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
          if (alloc_abort_done) begin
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

  // Completion fields and publish flag
  // They take no reset term, so that the reset copy of the control state
  // reaches no hold logic. Every command writes them before they are read.
  always_ff @(posedge clk) begin
    unique case (state)
      ST_IDLE: begin
        if (cmd.cmd_valid && cmd.cmd_ready) begin
          cpl_code_q <= ERR_NONE;
          cpl_no_change_q <= 1'b0;
          cpl_level_q <= '0;
        end
      end
      ST_DFLT_DATA: begin
        if (rd_ready && !is_add && !root_dflt_valid) begin
          cpl_no_change_q <= 1'b1;
        end
      end
      ST_WALK_STEP: begin
        if (!walk_old_child && !is_add) begin
          cpl_no_change_q <= 1'b1;
        end
      end
      ST_RUN_REQ, ST_NODE_REQ: begin
        if (alloc_ack && !alloc_ok && (retry_q || alloc_limbo_empty)) begin
          cpl_code_q  <= ERR_POOL_FULL;
          cpl_level_q <= cur;
        end
      end
      ST_RETURN: begin
        if (res_kind == RES_SAME) begin
          cover_publish_q <= 1'b0;
          if (!cover_q) begin
            cpl_no_change_q <= !is_add;
          end
        end else if ((cur == '0) ||
                     (res_child && !lv_virtual[cur-1'b1] && lv_path_child[cur-1'b1])) begin
          cover_publish_q <= 1'b1;
        end
      end
      ST_COVER_NEXT: begin
        if (!cover_descend && !cover_more && (cur == depth_q) && !cover_publish_q) begin
          cpl_no_change_q <= !is_add && !cover_changed_q;
        end
      end
      default: ;
    endcase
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

endmodule
