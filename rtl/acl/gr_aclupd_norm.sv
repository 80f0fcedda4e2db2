// ACL rule delete and normalization

module gr_aclupd_norm
  import gr_pkg::*;
  import gr_aclupd_pkg::*;
(
    // Step and command
    input state_e                          state,
    input logic        [  ACL_TABLE_W-1:0] table_id,
    input logic        [    RULE_ID_W-1:0] rule_id,
    input logic                            commit,
    input logic                            committed_gen,
    input logic                            stage_full,
    input acl_bucket_t [              1:0] words,
    input logic                            dir_rd_valid,
    input dir_entry_t                      dir_rd_data,
    input location_t                       dir_location,
    input logic        [STAGE_COUNT_W-1:0] stage_count,
    input logic        [STAGE_INDEX_W-1:0] norm_index,
    input logic                            stage_rd_void,
    input location_t                       stage_rd_location,
    input acl_slot_t                       stash_rd_data,

    // Requests of the delete and normalization steps
    gr_aclupd_req_if.unit req,

    // Slot worked on and its new state
    output slot_state_e focus_state,
    output logic        norm_change,
    output logic        norm_last
);

  location_t focus;
  acl_slot_t focus_slot;
  acl_slot_t norm_slot;
  step_request_t request;

  // Slot that a delete or a normalization step works on
  always_comb begin
    focus = (state == S_DEL_DIR || state == S_DEL_DATA || state == S_DEL_DECIDE) ?
        dir_location : stage_rd_location;
    if (state == S_DEL_DIR) begin
      focus = dir_rd_data.location;
    end
    focus_slot = focus.stash ? stash_rd_data : words[focus.way][focus.index[ACL_SLOT_W-1:0]];
  end

  assign focus_state = focus_slot.state;

  // New state of a staged slot after a commit or a discard
  always_comb begin
    norm_slot   = focus_slot;
    norm_change = 1'b1;
    unique case (focus_slot.state)
      SLOT_INS: norm_slot.state = commit ? SLOT_LIVE : SLOT_FREE;
      SLOT_DEL: norm_slot.state = commit ? SLOT_FREE : SLOT_LIVE;
      default:  norm_change = 1'b0;
    endcase
  end

  assign norm_last = STAGE_COUNT_W'(norm_index) == stage_count - 1'b1;

  // Read the whole stash entry of the delete or the normalization step
  assign req.stash_rd_table = focus.table_id;
  assign req.stash_rd_index = focus.index[ACL_STASH_W-1:0];

  always_comb begin
    req.stash_rd_en = 1'b0;
    if (state == S_DEL_DIR) begin
      req.stash_rd_en = dir_rd_valid && dir_rd_data.present && focus.stash;
    end
    if (state == S_NORM_READ) begin
      req.stash_rd_en = !stage_rd_void && focus.stash;
    end
  end

  // Drive the ports of each delete and normalization step
  always_comb begin
    request.ctl_issue = 1'b0;
    request.ctl_rd_table = table_id;
    request.ctl_rd_en = '0;
    request.ctl_rd_bucket = '0;
    request.wr_en = 1'b0;
    request.wr_table = table_id;
    request.wr_way = 1'b0;
    request.wr_bucket = '0;
    request.wr_data = '0;
    request.stash_wr_en = 1'b0;
    request.stash_wr_index = '0;
    request.stash_wr_data = '0;
    request.dir_rd_en = 1'b0;
    request.dir_rd_id = rule_id;
    request.dir_wr_en = 1'b0;
    request.dir_wr_id = rule_id;
    request.dir_wr_data = '0;
    request.stage_add = 1'b0;
    request.stage_add_void = 1'b0;
    request.stage_add_location = '0;
    request.stage_relocate = 1'b0;
    request.stage_clear = 1'b0;
    request.fill_up = 1'b0;
    request.fill_down = 1'b0;
    request.fill_table = table_id;

    unique case (state)
      S_DEL_START: begin
        request.dir_rd_en = 1'b1;
      end

      S_DEL_DIR: begin
        request.ctl_rd_table = focus.table_id;
        request.ctl_issue = dir_rd_valid && dir_rd_data.present;
        if (dir_rd_valid && dir_rd_data.present && !focus.stash) begin
          request.ctl_rd_en[focus.way] = 1'b1;
          request.ctl_rd_bucket[focus.way] = focus.bucket;
        end
      end

      S_DEL_DECIDE: begin
        request.wr_table   = focus.table_id;
        request.fill_table = focus.table_id;
        if (focus_slot.state != SLOT_DEL && focus_slot.state != SLOT_FREE && !stage_full) begin
          request.stage_add = 1'b1;
          request.stage_add_location = focus;
          request.stash_wr_en = focus.stash;
          request.stash_wr_index = focus.index[ACL_STASH_W-1:0];
          request.wr_en = !focus.stash;
          request.wr_way = focus.way;
          request.wr_bucket = focus.bucket;
          if (focus_slot.state == SLOT_INS) begin
            request.stash_wr_data = '{
                state: SLOT_FREE,
                gen: focus_slot.gen,
                rule: focus_slot.rule
            };
            request.stage_add_void = 1'b1;
            request.dir_wr_en = 1'b1;
            request.fill_down = 1'b1;
          end else begin
            request.stash_wr_data = '{
                state: SLOT_DEL,
                gen: ~committed_gen,
                rule: focus_slot.rule
            };
          end
          request.wr_data =
              replace_slot(words[focus.way], focus.index[ACL_SLOT_W-1:0], request.stash_wr_data);
        end
      end

      S_NORM_READ: begin
        request.ctl_rd_table = focus.table_id;
        request.stage_clear = stage_rd_void && norm_last;
        request.ctl_issue = !stage_rd_void;
        if (!stage_rd_void && !focus.stash) begin
          request.ctl_rd_en[focus.way] = 1'b1;
          request.ctl_rd_bucket[focus.way] = focus.bucket;
        end
      end

      S_NORM_WRITE: begin
        request.wr_table   = focus.table_id;
        request.fill_table = focus.table_id;
        if (norm_change) begin
          request.stash_wr_en = focus.stash;
          request.stash_wr_index = focus.index[ACL_STASH_W-1:0];
          request.stash_wr_data = norm_slot;
          request.wr_en = !focus.stash;
          request.wr_way = focus.way;
          request.wr_bucket = focus.bucket;
          request.wr_data = replace_slot(words[focus.way], focus.index[ACL_SLOT_W-1:0], norm_slot);
          if (norm_slot.state == SLOT_FREE) begin
            request.dir_wr_en = 1'b1;
            request.dir_wr_id = focus_slot.rule.id;
            request.fill_down = 1'b1;
          end
        end
        request.stage_clear = norm_last;
      end

      default: begin
      end
    endcase
  end

  assign req.request = request;

endmodule
