// ACL insert search and path execution

module gr_aclupd_insert
  import gr_pkg::*;
  import gr_aclupd_pkg::*;
(
    input logic clk,
    input logic rst,

    // Step and command
    input state_e                         state,
    input logic        [ ACL_TABLE_W-1:0] table_id,
    input acl_tuple_t                     tuple,
    input acl_slot_t                      new_slot,
    input logic                           field_bad,
    input logic                           present,
    input logic                           stage_full,
    input acl_bucket_t [             1:0] words,
    input logic                           cur_way,
    input logic        [ CANDIDATE_W-1:0] pick_start,
    input logic        [PATH_INDEX_W-1:0] exec_index,
    input logic                           exec_new,
    input location_t                      dest,
    input slot_state_e                    stash_rd_state,

    // Requests of the insert steps
    gr_aclupd_req_if.unit req,

    // Search results
    output logic                          hash_done,
    output logic                          home_has_free,
    output logic                          home_way,
    output logic      [ACL_BUCKET_AW-1:0] cur_bucket,
    output logic      [   ACL_SLOT_W-1:0] cur_free_slot,
    output logic      [PATH_LENGTH_W-1:0] path_length,
    output logic                          path_end_free,
    output logic                          path_end_stash,
    output location_t                     src_location,

    // Executed path, observed by the bound checker
    output logic move_valid,
    output logic move_src_valid,
    output logic move_dst_occupied
);

  logic          [              1:0][ACL_BUCKET_AW-1:0] home_bucket_q;
  logic          [   CANDIDATES-1:0]                    home_free;
  logic          [    ACL_SLOTS-1:0]                    cur_free;
  logic          [    ACL_SLOTS-1:0]                    cur_eligible;
  logic          [  CANDIDATE_W-1:0]                    home_choice;
  // The choice wraps over a doubled mask, so its top bit is not a slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [  CANDIDATE_W-1:0]                    cur_choice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   ACL_SLOT_W-1:0]                    home_slot;
  acl_slot_t                                            carry;
  step_request_t                                        request;

  // Hash pipeline
  logic                                                 hash_start;
  // Only the hashed fields of the rule reach the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t                                            hash_rule;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ACL_BUCKET_AW-1:0]                    hash_bucket0;
  logic          [ACL_BUCKET_AW-1:0]                    hash_bucket1;
  logic          [ACL_BUCKET_AW-1:0]                    hash_alt_bucket;

  // Path registers
  logic                                                 path_clear;
  logic                                                 path_push;
  logic                                                 path_push_way;
  logic          [ACL_BUCKET_AW-1:0]                    path_push_bucket;
  logic          [   ACL_SLOT_W-1:0]                    path_push_slot;
  logic                                                 path_probe;
  logic          [    ACL_SLOTS-1:0]                    on_path;
  logic                                                 path_rd_way;
  logic          [ACL_BUCKET_AW-1:0]                    path_rd_bucket;
  logic          [   ACL_SLOT_W-1:0]                    path_rd_slot;

  // Free and eligible slots of the buckets read
  always_comb begin
    for (int slot = 0; slot < ACL_SLOTS; slot++) begin
      home_free[slot] = words[0][slot].state == SLOT_FREE;
      home_free[ACL_SLOTS+slot] = words[1][slot].state == SLOT_FREE;
      cur_free[slot] = words[cur_way][slot].state == SLOT_FREE;
    end
  end

  // Skip slots that the path already holds. Executing a path through one slot
  // twice would overwrite a rule that had just moved there.
  assign cur_eligible = ~cur_free & ~on_path;

  // Take the first free home slot, or else start the path at a random one
  always_comb begin
    if (home_free != '0) begin
      home_choice = first_set(home_free);
    end else begin
      home_choice = rotate_pick('1, pick_start);
    end
  end

  assign home_has_free = home_free != '0;
  assign {home_way, home_slot} = home_choice;
  assign cur_free_slot = ACL_SLOT_W'(first_set(CANDIDATES'(cur_free)));
  assign cur_choice = rotate_pick({cur_eligible, cur_eligible}, pick_start);
  assign path_end_free = cur_free != '0;
  assign path_end_stash = path_length == PATH_LENGTH_W'(ACL_MAX_MOVES) || cur_eligible == '0;
  assign hash_alt_bucket = cur_way ? hash_bucket1 : hash_bucket0;

  // Source of the current move, from the path registers
  always_comb begin
    src_location = '0;
    src_location.table_id = table_id;
    src_location.way = path_rd_way;
    src_location.bucket = path_rd_bucket;
    src_location.index = INDEX_W'(path_rd_slot);
    carry = exec_new ? new_slot : words[path_rd_way][path_rd_slot];
  end

  // State of the stash entry at the path end
  assign req.stash_rd_en = 1'b0;
  assign req.stash_rd_table = table_id;
  assign req.stash_rd_index = dest.index[ACL_STASH_W-1:0];

  // Drive the ports of each insert step
  always_comb begin
    hash_start = 1'b0;
    hash_rule = new_slot.rule;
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
    request.stash_wr_data = carry;
    request.dir_rd_en = 1'b0;
    request.dir_rd_id = new_slot.rule.id;
    request.dir_wr_en = 1'b0;
    request.dir_wr_id = new_slot.rule.id;
    request.dir_wr_data = '0;
    request.stage_add = 1'b0;
    request.stage_add_void = 1'b0;
    request.stage_add_location = '0;
    request.stage_relocate = 1'b0;
    request.stage_clear = 1'b0;
    request.fill_up = 1'b0;
    request.fill_down = 1'b0;
    request.fill_table = table_id;
    path_clear = 1'b0;
    path_push = 1'b0;
    path_push_way = 1'b0;
    path_push_bucket = '0;
    path_push_slot = '0;
    path_probe = 1'b0;
    move_valid = 1'b0;
    move_src_valid = 1'b0;
    move_dst_occupied = 1'b0;

    unique case (state)
      S_INS_START: begin
        request.dir_rd_en = 1'b1;
        hash_start = 1'b1;
        path_clear = 1'b1;
      end

      S_INS_HASH: begin
        if (hash_done && !field_bad && !present && !stage_full) begin
          request.ctl_issue = 1'b1;
          request.ctl_rd_en = 2'b11;
          request.ctl_rd_bucket = {hash_bucket1, hash_bucket0};
        end
      end

      S_INS_PICK: begin
        if (home_has_free) begin
          request.wr_en = 1'b1;
          request.wr_way = home_way;
          request.wr_bucket = home_bucket_q[home_way];
          request.wr_data = replace_slot(words[home_way], home_slot, new_slot);
          request.dir_wr_en = 1'b1;
          request.dir_wr_data = '{
              present: 1'b1,
              location: '{table_id, 1'b0, home_way, home_bucket_q[home_way], INDEX_W'(home_slot)}
          };
          request.stage_add = 1'b1;
          request.stage_add_location = request.dir_wr_data.location;
          request.fill_up = 1'b1;
        end else begin
          path_push = 1'b1;
          path_push_way = home_way;
          path_push_bucket = home_bucket_q[home_way];
          path_push_slot = home_slot;
          hash_start = 1'b1;
          hash_rule = words[home_way][home_slot].rule;
        end
      end

      S_PATH_HASH: begin
        if (hash_done) begin
          request.ctl_issue = 1'b1;
          request.ctl_rd_en[cur_way] = 1'b1;
          request.ctl_rd_bucket[cur_way] = hash_alt_bucket;
          path_probe = 1'b1;
        end
      end

      S_PATH_PICK: begin
        if (!path_end_free && !path_end_stash) begin
          path_push = 1'b1;
          path_push_way = cur_way;
          path_push_bucket = cur_bucket;
          path_push_slot = cur_choice[ACL_SLOT_W-1:0];
          hash_start = 1'b1;
          hash_rule = words[cur_way][cur_choice[ACL_SLOT_W-1:0]].rule;
        end
      end

      S_EXEC_READ: begin
        request.ctl_issue = 1'b1;
        if (!exec_new) begin
          request.ctl_rd_en[path_rd_way] = 1'b1;
          request.ctl_rd_bucket[path_rd_way] = path_rd_bucket;
        end
        if (!dest.stash) begin
          request.ctl_rd_en[dest.way] = 1'b1;
          request.ctl_rd_bucket[dest.way] = dest.bucket;
        end
      end

      // Write the moved rule to its new place, whose old rule already moved
      S_EXEC_WRITE: begin
        if (dest.stash) begin
          request.stash_wr_en = 1'b1;
          request.stash_wr_index = dest.index[ACL_STASH_W-1:0];
          move_dst_occupied = stash_rd_state != SLOT_FREE;
        end else begin
          request.wr_en = 1'b1;
          request.wr_way = dest.way;
          request.wr_bucket = dest.bucket;
          request.wr_data = replace_slot(words[dest.way], dest.index[ACL_SLOT_W-1:0], carry);
          move_dst_occupied = words[dest.way][dest.index[ACL_SLOT_W-1:0]].state != SLOT_FREE;
        end
        request.dir_wr_en = 1'b1;
        request.dir_wr_id = carry.rule.id;
        request.dir_wr_data = '{present: 1'b1, location: dest};
        move_valid = 1'b1;
        move_src_valid = !exec_new;
        if (exec_new) begin
          request.stage_add = 1'b1;
          request.stage_add_location = dest;
          request.fill_up = 1'b1;
        end else begin
          request.stage_relocate = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  assign req.request = request;

  // Capture the home buckets and the bucket of each path step
  always_ff @(posedge clk) begin
    if (state == S_INS_HASH) begin
      home_bucket_q <= {hash_bucket1, hash_bucket0};
    end
    if (state == S_PATH_HASH) begin
      cur_bucket <= hash_alt_bucket;
    end
  end

  gr_aclupd_hash u_hash (
      .clk     (clk),
      .rst     (rst),
      .start   (hash_start),
      .tuple   (tuple),
      // Ports hash by their low bound, which is the port when exact
      .vrf     (hash_rule.vrf),
      .src     (hash_rule.src),
      .dst     (hash_rule.dst),
      .protocol(hash_rule.protocol),
      .sport   (hash_rule.sport_lo),
      .dport   (hash_rule.dport_lo),
      .done    (hash_done),
      .bucket0 (hash_bucket0),
      .bucket1 (hash_bucket1)
  );

  gr_aclupd_path u_path (
      .clk         (clk),
      .rst         (rst),
      .clear       (path_clear),
      .length      (path_length),
      .push        (path_push),
      .push_way    (path_push_way),
      .push_bucket (path_push_bucket),
      .push_slot   (path_push_slot),
      .probe       (path_probe),
      .probe_way   (cur_way),
      .probe_bucket(hash_alt_bucket),
      .on_path     (on_path),
      .rd_index    (exec_index),
      .rd_way      (path_rd_way),
      .rd_bucket   (path_rd_bucket),
      .rd_slot     (path_rd_slot)
  );

endmodule
