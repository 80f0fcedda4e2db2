// ACL rule engine

module gr_aclupd
  import gr_pkg::*;
(
    input logic             clk,
    input logic             rst,
          gr_cmd_if.engine  cmd,
          gr_acl_tbl_if.upd tbl,
          gr_csr_if.aclupd  csr
);

  localparam int unsigned INDEX_W = (ACL_STASH_W > ACL_SLOT_W) ? ACL_STASH_W : ACL_SLOT_W;
  localparam int unsigned STAGE_COUNT_W = $clog2(ACL_STAGE_DEPTH + 1);
  localparam int unsigned STAGE_INDEX_W = $clog2(ACL_STAGE_DEPTH);
  localparam int unsigned PATH_LENGTH_W = $clog2(ACL_MAX_MOVES + 1);
  localparam int unsigned PATH_INDEX_W = $clog2(ACL_MAX_MOVES);
  localparam int unsigned FILL_W = $clog2(2 * ACL_BUCKETS * ACL_SLOTS + ACL_STASH + 1);
  localparam int unsigned CANDIDATES = 2 * ACL_SLOTS;
  localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES);
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam int unsigned LAND_W = $clog2(ACL_WR_LAT + 1);

  typedef struct packed {
    logic [ACL_TABLE_W-1:0]   table_id;
    logic                     stash;
    logic                     way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    logic [INDEX_W-1:0]       index;
  } location_t;

  typedef struct packed {
    logic      present;
    location_t location;
  } dir_entry_t;

  localparam int unsigned LOC_W = $bits(location_t);
  localparam int unsigned DIR_W = $bits(dir_entry_t);

  typedef enum logic [4:0] {
    S_SWEEP,
    S_SWEEP_WAIT,
    S_IDLE,
    S_INS_START,
    S_INS_DIR,
    S_INS_HASH,
    S_INS_READ,
    S_INS_PICK,
    S_PATH_HASH,
    S_PATH_READ,
    S_PATH_PICK,
    S_EXEC_READ,
    S_EXEC_DATA,
    S_EXEC_WRITE,
    S_DEL_START,
    S_DEL_DIR,
    S_DEL_DATA,
    S_DEL_DECIDE,
    S_NORM_START,
    S_NORM_READ,
    S_NORM_DATA,
    S_NORM_WRITE,
    S_TUPLE,
    S_CPL
  } state_e;

  // Lowest set bit of a mask
  function automatic logic [CANDIDATE_W-1:0] first_set(input logic [CANDIDATES-1:0] mask);
    logic [CANDIDATE_W-1:0] choice;
    choice = '0;
    for (int index = CANDIDATES - 1; index >= 0; index--) begin
      if (mask[index]) begin
        choice = CANDIDATE_W'(index);
      end
    end
    return choice;
  endfunction

  // First set bit at or after a pseudo-random start, wrapping around
  function automatic logic [CANDIDATE_W-1:0] rotate_pick(input logic [CANDIDATES-1:0] mask,
                                                         input logic [CANDIDATE_W-1:0] start);
    logic [CANDIDATE_W-1:0] choice;
    logic [CANDIDATE_W-1:0] index;
    logic found;
    choice = '0;
    found  = 1'b0;
    for (int offset = 0; offset < CANDIDATES; offset++) begin
      index = start + CANDIDATE_W'(offset);
      if (!found && mask[index]) begin
        choice = index;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic acl_bucket_t replace_slot(
      input acl_bucket_t word, input logic [ACL_SLOT_W-1:0] index, input acl_slot_t slot);
    acl_bucket_t result;
    result = word;
    result[index] = slot;
    return result;
  endfunction

  // Rule checks that need the table's tuple
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rule_bad(input acl_rule_t rule, input acl_tuple_t fit);
    logic [LEN_W-1:0] max_len;
    max_len = family_max_len(rule.family);
    return rule.src_len > max_len || rule.dst_len > max_len || rule.sport_lo > rule.sport_hi ||
        rule.dport_lo > rule.dport_hi ||
        (rule.action == ACT_REDIRECT && rule.target.ecmp &&
         (32'(rule.target.index) >> GROUP_W) != 0) || rule.family != fit.family ||
        rule.src_len < fit.src_len || rule.dst_len < fit.dst_len ||
        (fit.protocol_exact && rule.protocol_any) ||
        (fit.sport_exact && rule.sport_lo != rule.sport_hi) ||
        (fit.dport_exact && rule.dport_lo != rule.dport_hi);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic tuple_bad(input logic family, input logic [LEN_W-1:0] src_len,
                                     input logic [LEN_W-1:0] dst_len);
    return src_len > family_max_len(family) || dst_len > family_max_len(family);
  endfunction

  state_e                                              state;
  // Route and next-hop fields of the command are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                                                cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_rule_t                                           accepted_rule;
  error_e                                              code_q;
  logic                                                no_change_q;
  logic                                                init_done_q;
  logic        [ ACL_BUCKET_AW-1:0]                    sweep_bucket;
  logic                                                committed_gen_q;
  acl_tuple_t  [    ACL_TABLES-1:0]                    tuple_q;
  logic        [    ACL_TABLES-1:0][       FILL_W-1:0] fill_q;
  logic        [       RULE_ID_W:0]                    rules_q;
  logic        [        LFSR_W-1:0]                    lfsr;
  logic                                                cmd_fire;
  acl_tuple_t                                          table_tuple;
  acl_slot_t                                           new_slot;

  // Insert and path search
  logic                                                field_bad_q;
  logic                                                present_q;
  logic        [               1:0][ACL_BUCKET_AW-1:0] home_bucket_q;
  acl_bucket_t [               1:0]                    words_q;
  logic                                                cur_way_q;
  logic        [ ACL_BUCKET_AW-1:0]                    cur_bucket_q;
  logic        [    CANDIDATES-1:0]                    home_free;
  logic        [     ACL_SLOTS-1:0]                    cur_free;
  logic        [     ACL_SLOTS-1:0]                    cur_eligible;
  logic        [   CANDIDATE_W-1:0]                    home_choice;
  // The choice wraps over a doubled mask, so its top bit is not a slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   CANDIDATE_W-1:0]                    cur_choice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    ACL_SLOT_W-1:0]                    cur_free_slot;
  logic                                                home_way;
  logic        [    ACL_SLOT_W-1:0]                    home_slot;
  logic                                                path_end_free;
  logic                                                path_end_stash;

  // Path execution
  logic        [  PATH_INDEX_W-1:0]                    exec_index_q;
  logic                                                exec_new_q;
  location_t                                           dest_q;
  location_t                                           src_location;
  acl_slot_t                                           carry;

  // Delete and normalization
  location_t                                           dir_location_q;
  logic        [ STAGE_INDEX_W-1:0]                    norm_index_q;
  location_t                                           focus;
  acl_slot_t                                           focus_slot;
  acl_slot_t                                           norm_slot;
  logic                                                norm_change;
  logic                                                norm_last;

  // Hash pipeline
  logic                                                hash_start;
  // Only the hashed fields of the rule reach the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t                                           hash_rule;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                hash_done;
  logic        [ ACL_BUCKET_AW-1:0]                    hash_bucket0;
  logic        [ ACL_BUCKET_AW-1:0]                    hash_bucket1;
  logic        [ ACL_BUCKET_AW-1:0]                    hash_alt_bucket;

  // Control copy
  logic                                                ctl_issue;
  logic        [ACL_CTL_RD_LAT-1:0]                    ctl_pending;
  logic                                                ctl_done;
  logic        [        LAND_W-1:0]                    land_q;
  logic                                                landed;
  logic        [   ACL_TABLE_W-1:0]                    ctl_rd_table;
  logic        [               1:0]                    ctl_rd_en;
  logic        [               1:0][ACL_BUCKET_AW-1:0] ctl_rd_bucket;
  acl_bucket_t [               1:0]                    ctl_rd_data;

  // Bucket write to every copy
  logic                                                wr_en;
  logic                                                wr_all;
  logic        [   ACL_TABLE_W-1:0]                    wr_table;
  logic                                                wr_way;
  logic        [ ACL_BUCKET_AW-1:0]                    wr_bucket;
  acl_bucket_t                                         wr_data;

  // Stash
  logic                                                stash_wr_en;
  logic        [   ACL_STASH_W-1:0]                    stash_wr_index;
  acl_slot_t                                           stash_wr_data;
  logic        [   ACL_TABLE_W-1:0]                    stash_rd_table;
  logic        [   ACL_STASH_W-1:0]                    stash_rd_index;
  acl_slot_t                                           stash_rd_data;
  logic                                                stash_free_any;
  logic        [   ACL_STASH_W-1:0]                    stash_free_index;

  // Directory
  logic                                                dir_init_done;
  logic                                                dir_rd_en;
  logic                                                dir_rd_valid;
  logic        [     RULE_ID_W-1:0]                    dir_rd_id;
  dir_entry_t                                          dir_rd_data;
  logic                                                dir_wr_en;
  logic        [     RULE_ID_W-1:0]                    dir_wr_id;
  dir_entry_t                                          dir_wr_data;

  // Staged list
  logic        [ STAGE_COUNT_W-1:0]                    stage_count;
  logic                                                stage_full;
  logic                                                stage_add;
  logic                                                stage_add_void;
  location_t                                           stage_add_location;
  logic                                                stage_relocate;
  logic                                                stage_clear;
  logic                                                stage_rd_void;
  location_t                                           stage_rd_location;

  // Path registers
  logic                                                path_clear;
  logic        [ PATH_LENGTH_W-1:0]                    path_length;
  logic                                                path_push;
  logic                                                path_push_way;
  logic        [ ACL_BUCKET_AW-1:0]                    path_push_bucket;
  logic        [    ACL_SLOT_W-1:0]                    path_push_slot;
  logic                                                path_probe;
  logic        [     ACL_SLOTS-1:0]                    on_path;
  logic                                                path_rd_way;
  logic        [ ACL_BUCKET_AW-1:0]                    path_rd_bucket;
  logic        [    ACL_SLOT_W-1:0]                    path_rd_slot;

  // Counter changes
  logic                                                fill_up;
  logic                                                fill_down;
  logic        [   ACL_TABLE_W-1:0]                    fill_table;

  // Executed path, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                move_valid;
  logic                                                move_src_valid;
  logic                                                move_dst_occupied;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_fire = cmd.cmd_valid && cmd.cmd_ready;
  assign table_tuple = tuple_q[cmd_q.acl_table];
  assign new_slot = '{state: SLOT_INS, gen: ~committed_gen_q, rule: cmd_q.acl_rule};

  // Handshakes
  // Gate both with rst, because the state reads idle or complete in the
  // first reset cycle and no transfer may happen while reset is asserted.
  // Hold the completion until the last bucket write lands, so that a
  // lookup after the completion sees every change of the command.
  assign cmd.cmd_ready = (state == S_IDLE) && !rst;
  assign cmd.cpl_valid = (state == S_CPL) && landed && !rst;

  always_comb begin
    cmd.cpl_data = '0;
    cmd.cpl_data.tag = cmd_q.tag;
    cmd.cpl_data.opcode = cmd_q.opcode;
    cmd.cpl_data.code = code_q;
    cmd.cpl_data.no_change = no_change_q;
  end

  // Table and register outputs
  assign tbl.wr_en = wr_en;
  assign tbl.wr_all = wr_all;
  assign tbl.wr_table = wr_table;
  assign tbl.wr_way = wr_way;
  assign tbl.wr_bucket = wr_bucket;
  assign tbl.wr_data = wr_data;
  assign tbl.committed_gen = committed_gen_q;
  assign tbl.tuple = tuple_q;

  assign csr.acl_init_done = init_done_q;
  assign csr.acl_tuple = tuple_q;
  assign csr.acl_committed_gen = committed_gen_q;
  assign csr.acl_staged = stage_count;
  assign csr.acl_rules = rules_q;

  // Mask the prefixes to their lengths on acceptance
  always_comb begin
    accepted_rule = cmd.cmd_data.acl_rule;
    accepted_rule.src &= prefix_mask(accepted_rule.family, accepted_rule.src_len);
    accepted_rule.dst &= prefix_mask(accepted_rule.family, accepted_rule.dst_len);
  end

  // Free and eligible slots of the buckets read
  always_comb begin
    for (int slot = 0; slot < ACL_SLOTS; slot++) begin
      home_free[slot] = words_q[0][slot].state == SLOT_FREE;
      home_free[ACL_SLOTS+slot] = words_q[1][slot].state == SLOT_FREE;
      cur_free[slot] = words_q[cur_way_q][slot].state == SLOT_FREE;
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
      home_choice = rotate_pick('1, lfsr[CANDIDATE_W-1:0]);
    end
  end

  assign {home_way, home_slot} = home_choice;
  assign cur_free_slot = ACL_SLOT_W'(first_set(CANDIDATES'(cur_free)));
  assign cur_choice = rotate_pick({cur_eligible, cur_eligible}, lfsr[CANDIDATE_W-1:0]);
  assign path_end_free = cur_free != '0;
  assign path_end_stash = path_length == PATH_LENGTH_W'(ACL_MAX_MOVES) || cur_eligible == '0;
  assign hash_alt_bucket = cur_way_q ? hash_bucket1 : hash_bucket0;

  // Slot that a delete or a normalization step works on
  always_comb begin
    focus = (state == S_DEL_DIR || state == S_DEL_DATA || state == S_DEL_DECIDE) ?
        dir_location_q : stage_rd_location;
    if (state == S_DEL_DIR) begin
      focus = dir_rd_data.location;
    end
    focus_slot = focus.stash ? stash_rd_data : words_q[focus.way][focus.index[ACL_SLOT_W-1:0]];
  end

  // Stash entry of the delete, the normalization step or the path end
  always_comb begin
    stash_rd_table = cmd_q.acl_table;
    stash_rd_index = dest_q.index[ACL_STASH_W-1:0];
    if (state == S_DEL_DECIDE || state == S_NORM_WRITE) begin
      stash_rd_table = focus.table_id;
      stash_rd_index = focus.index[ACL_STASH_W-1:0];
    end
  end

  // New state of a staged slot after a commit or a discard
  always_comb begin
    norm_slot   = focus_slot;
    norm_change = 1'b1;
    unique case (focus_slot.state)
      SLOT_INS: norm_slot.state = (cmd_q.opcode == OP_ACL_COMMIT) ? SLOT_LIVE : SLOT_FREE;
      SLOT_DEL: norm_slot.state = (cmd_q.opcode == OP_ACL_COMMIT) ? SLOT_FREE : SLOT_LIVE;
      default:  norm_change = 1'b0;
    endcase
  end

  assign norm_last = STAGE_COUNT_W'(norm_index_q) == stage_count - 1'b1;

  // Source of the current move, from the path registers
  always_comb begin
    src_location = '0;
    src_location.table_id = cmd_q.acl_table;
    src_location.way = path_rd_way;
    src_location.bucket = path_rd_bucket;
    src_location.index = INDEX_W'(path_rd_slot);
    carry = exec_new_q ? new_slot : words_q[path_rd_way][path_rd_slot];
  end

  // Drive the RAM, stash, directory and list ports of each state
  always_comb begin
    hash_start = 1'b0;
    hash_rule = cmd_q.acl_rule;
    ctl_issue = 1'b0;
    ctl_rd_table = cmd_q.acl_table;
    ctl_rd_en = '0;
    ctl_rd_bucket = '0;
    wr_en = 1'b0;
    wr_all = 1'b0;
    wr_table = cmd_q.acl_table;
    wr_way = 1'b0;
    wr_bucket = '0;
    wr_data = '0;
    stash_wr_en = 1'b0;
    stash_wr_index = '0;
    stash_wr_data = carry;
    dir_rd_en = 1'b0;
    dir_rd_id = cmd_q.acl_rule.id;
    dir_wr_en = 1'b0;
    dir_wr_id = cmd_q.acl_rule.id;
    dir_wr_data = '0;
    stage_add = 1'b0;
    stage_add_void = 1'b0;
    stage_add_location = '0;
    stage_relocate = 1'b0;
    stage_clear = 1'b0;
    path_clear = 1'b0;
    path_push = 1'b0;
    path_push_way = 1'b0;
    path_push_bucket = '0;
    path_push_slot = '0;
    path_probe = 1'b0;
    fill_up = 1'b0;
    fill_down = 1'b0;
    fill_table = cmd_q.acl_table;
    move_valid = 1'b0;
    move_src_valid = 1'b0;
    move_dst_occupied = 1'b0;

    unique case (state)
      S_SWEEP: begin
        wr_en = 1'b1;
        wr_all = 1'b1;
        wr_bucket = sweep_bucket;
      end

      S_INS_START: begin
        dir_rd_en  = 1'b1;
        hash_start = 1'b1;
        path_clear = 1'b1;
      end

      S_INS_HASH: begin
        if (hash_done && !field_bad_q && !present_q && !stage_full) begin
          ctl_issue = 1'b1;
          ctl_rd_en = 2'b11;
          ctl_rd_bucket = {hash_bucket1, hash_bucket0};
        end
      end

      S_INS_PICK: begin
        if (home_free != '0) begin
          wr_en = 1'b1;
          wr_way = home_way;
          wr_bucket = home_bucket_q[home_way];
          wr_data = replace_slot(words_q[home_way], home_slot, new_slot);
          dir_wr_en = 1'b1;
          dir_wr_data = '{
              present: 1'b1,
              location: '{
                  cmd_q.acl_table,
                  1'b0,
                  home_way,
                  home_bucket_q[home_way],
                  INDEX_W'(home_slot)
              }
          };
          stage_add = 1'b1;
          stage_add_location = dir_wr_data.location;
          fill_up = 1'b1;
        end else begin
          path_push = 1'b1;
          path_push_way = home_way;
          path_push_bucket = home_bucket_q[home_way];
          path_push_slot = home_slot;
          hash_start = 1'b1;
          hash_rule = words_q[home_way][home_slot].rule;
        end
      end

      S_PATH_HASH: begin
        if (hash_done) begin
          ctl_issue = 1'b1;
          ctl_rd_en[cur_way_q] = 1'b1;
          ctl_rd_bucket[cur_way_q] = hash_alt_bucket;
          path_probe = 1'b1;
        end
      end

      S_PATH_PICK: begin
        if (!path_end_free && !path_end_stash) begin
          path_push = 1'b1;
          path_push_way = cur_way_q;
          path_push_bucket = cur_bucket_q;
          path_push_slot = cur_choice[ACL_SLOT_W-1:0];
          hash_start = 1'b1;
          hash_rule = words_q[cur_way_q][cur_choice[ACL_SLOT_W-1:0]].rule;
        end
      end

      S_EXEC_READ: begin
        ctl_issue = 1'b1;
        if (!exec_new_q) begin
          ctl_rd_en[path_rd_way] = 1'b1;
          ctl_rd_bucket[path_rd_way] = path_rd_bucket;
        end
        if (!dest_q.stash) begin
          ctl_rd_en[dest_q.way] = 1'b1;
          ctl_rd_bucket[dest_q.way] = dest_q.bucket;
        end
      end

      // Write the moved rule to its new place, whose old rule already moved
      S_EXEC_WRITE: begin
        if (dest_q.stash) begin
          stash_wr_en = 1'b1;
          stash_wr_index = dest_q.index[ACL_STASH_W-1:0];
          move_dst_occupied = stash_rd_data.state != SLOT_FREE;
        end else begin
          wr_en = 1'b1;
          wr_way = dest_q.way;
          wr_bucket = dest_q.bucket;
          wr_data = replace_slot(words_q[dest_q.way], dest_q.index[ACL_SLOT_W-1:0], carry);
          move_dst_occupied = words_q[dest_q.way][dest_q.index[ACL_SLOT_W-1:0]].state != SLOT_FREE;
        end
        dir_wr_en = 1'b1;
        dir_wr_id = carry.rule.id;
        dir_wr_data = '{present: 1'b1, location: dest_q};
        move_valid = 1'b1;
        move_src_valid = !exec_new_q;
        if (exec_new_q) begin
          stage_add = 1'b1;
          stage_add_location = dest_q;
          fill_up = 1'b1;
        end else begin
          stage_relocate = 1'b1;
        end
      end

      S_DEL_START: begin
        dir_rd_en = 1'b1;
      end

      S_DEL_DIR: begin
        ctl_rd_table = focus.table_id;
        if (dir_rd_valid && dir_rd_data.present && !focus.stash) begin
          ctl_issue = 1'b1;
          ctl_rd_en[focus.way] = 1'b1;
          ctl_rd_bucket[focus.way] = focus.bucket;
        end
      end

      S_DEL_DECIDE: begin
        wr_table   = focus.table_id;
        fill_table = focus.table_id;
        if (focus_slot.state != SLOT_DEL && focus_slot.state != SLOT_FREE && !stage_full) begin
          stage_add = 1'b1;
          stage_add_location = focus;
          stash_wr_en = focus.stash;
          stash_wr_index = focus.index[ACL_STASH_W-1:0];
          wr_en = !focus.stash;
          wr_way = focus.way;
          wr_bucket = focus.bucket;
          if (focus_slot.state == SLOT_INS) begin
            stash_wr_data = '{state: SLOT_FREE, gen: focus_slot.gen, rule: focus_slot.rule};
            stage_add_void = 1'b1;
            dir_wr_en = 1'b1;
            fill_down = 1'b1;
          end else begin
            stash_wr_data = '{state: SLOT_DEL, gen: ~committed_gen_q, rule: focus_slot.rule};
          end
          wr_data = replace_slot(words_q[focus.way], focus.index[ACL_SLOT_W-1:0], stash_wr_data);
        end
      end

      S_NORM_READ: begin
        ctl_rd_table = focus.table_id;
        stage_clear  = stage_rd_void && norm_last;
        if (!stage_rd_void && !focus.stash) begin
          ctl_issue = 1'b1;
          ctl_rd_en[focus.way] = 1'b1;
          ctl_rd_bucket[focus.way] = focus.bucket;
        end
      end

      S_NORM_WRITE: begin
        wr_table   = focus.table_id;
        fill_table = focus.table_id;
        if (norm_change) begin
          stash_wr_en = focus.stash;
          stash_wr_index = focus.index[ACL_STASH_W-1:0];
          stash_wr_data = norm_slot;
          wr_en = !focus.stash;
          wr_way = focus.way;
          wr_bucket = focus.bucket;
          wr_data = replace_slot(words_q[focus.way], focus.index[ACL_SLOT_W-1:0], norm_slot);
          if (norm_slot.state == SLOT_FREE) begin
            dir_wr_en = 1'b1;
            dir_wr_id = focus_slot.rule.id;
            fill_down = 1'b1;
          end
        end
        stage_clear = norm_last;
      end

      default: begin
      end
    endcase
  end

  // Sequence each command
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= S_SWEEP;
      sweep_bucket <= '0;
      init_done_q <= 1'b0;
      committed_gen_q <= 1'b0;
      tuple_q <= '0;
      code_q <= ERR_NONE;
      no_change_q <= 1'b0;
      exec_new_q <= 1'b0;
      exec_index_q <= '0;
      norm_index_q <= '0;
      cur_way_q <= 1'b0;
    end else begin
      unique case (state)
        S_SWEEP: begin
          sweep_bucket <= sweep_bucket + 1'b1;
          if (sweep_bucket == ACL_BUCKET_AW'(ACL_BUCKETS - 1)) begin
            state <= S_SWEEP_WAIT;
          end
        end

        S_SWEEP_WAIT: begin
          if (dir_init_done && landed) begin
            init_done_q <= 1'b1;
            state <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (cmd_fire) begin
            code_q <= ERR_NONE;
            no_change_q <= 1'b0;
            unique case (cmd.cmd_data.opcode)
              OP_ACL_INSERT: state <= S_INS_START;
              OP_ACL_DELETE: state <= S_DEL_START;
              OP_ACL_COMMIT, OP_ACL_DISCARD: begin
                if (stage_count == '0) begin
                  no_change_q <= 1'b1;
                  state <= S_CPL;
                end else begin
                  state <= S_NORM_START;
                end
              end
              OP_ACL_TUPLE:  state <= S_TUPLE;
              default: begin
                code_q <= ERR_BAD_OPCODE;
                state  <= S_CPL;
              end
            endcase
          end
        end

        S_INS_START: state <= S_INS_DIR;

        S_INS_DIR: begin
          if (dir_rd_valid) begin
            state <= S_INS_HASH;
          end
        end

        S_INS_HASH: begin
          if (hash_done) begin
            if (field_bad_q) begin
              code_q <= ERR_BAD_FIELD;
              state  <= S_CPL;
            end else if (present_q) begin
              code_q <= ERR_RULE_EXISTS;
              state  <= S_CPL;
            end else if (stage_full) begin
              code_q <= ERR_STAGE_FULL;
              state  <= S_CPL;
            end else begin
              state <= S_INS_READ;
            end
          end
        end

        S_INS_READ: begin
          if (ctl_done) begin
            state <= S_INS_PICK;
          end
        end

        S_INS_PICK: begin
          if (home_free != '0) begin
            state <= S_CPL;
          end else begin
            cur_way_q <= ~home_way;
            state <= S_PATH_HASH;
          end
        end

        S_PATH_HASH: begin
          if (hash_done) begin
            state <= S_PATH_READ;
          end
        end

        S_PATH_READ: begin
          if (ctl_done) begin
            state <= S_PATH_PICK;
          end
        end

        // End the path at a free slot or in the stash, or extend it
        S_PATH_PICK: begin
          exec_index_q <= PATH_INDEX_W'(path_length - 1'b1);
          exec_new_q <= 1'b0;
          dest_q <= '0;
          dest_q.table_id <= cmd_q.acl_table;
          if (path_end_free) begin
            dest_q.way <= cur_way_q;
            dest_q.bucket <= cur_bucket_q;
            dest_q.index <= INDEX_W'(cur_free_slot);
            state <= S_EXEC_READ;
          end else if (path_end_stash) begin
            dest_q.stash <= 1'b1;
            dest_q.index <= INDEX_W'(stash_free_index);
            if (stash_free_any) begin
              state <= S_EXEC_READ;
            end else begin
              code_q <= ERR_TABLE_FULL;
              state  <= S_CPL;
            end
          end else begin
            cur_way_q <= ~cur_way_q;
            state <= S_PATH_HASH;
          end
        end

        S_EXEC_READ: state <= S_EXEC_DATA;

        S_EXEC_DATA: begin
          if (ctl_done) begin
            state <= S_EXEC_WRITE;
          end
        end

        // Step back along the path, the vacated slot is the next destination
        S_EXEC_WRITE: begin
          if (exec_new_q) begin
            state <= S_CPL;
          end else begin
            dest_q <= src_location;
            if (exec_index_q == '0) begin
              exec_new_q <= 1'b1;
            end else begin
              exec_index_q <= exec_index_q - 1'b1;
            end
            state <= S_EXEC_READ;
          end
        end

        S_DEL_START: state <= S_DEL_DIR;

        S_DEL_DIR: begin
          if (!dir_rd_valid) begin
            state <= S_DEL_DIR;
          end else if (!dir_rd_data.present) begin
            code_q <= ERR_NOT_FOUND;
            state  <= S_CPL;
          end else begin
            state <= dir_rd_data.location.stash ? S_DEL_DECIDE : S_DEL_DATA;
          end
        end

        S_DEL_DATA: begin
          if (ctl_done) begin
            state <= S_DEL_DECIDE;
          end
        end

        S_DEL_DECIDE: begin
          if (focus_slot.state == SLOT_DEL || focus_slot.state == SLOT_FREE) begin
            code_q <= ERR_NOT_FOUND;
          end else if (stage_full) begin
            code_q <= ERR_STAGE_FULL;
          end
          state <= S_CPL;
        end

        // The generation flips once, before any slot is rewritten. The
        // staged bucket writes have landed by then, because the command
        // before the commit held its completion until they had.
        S_NORM_START: begin
          if (cmd_q.opcode == OP_ACL_COMMIT) begin
            committed_gen_q <= ~committed_gen_q;
          end
          norm_index_q <= '0;
          state <= S_NORM_READ;
        end

        S_NORM_READ: begin
          if (stage_rd_void) begin
            norm_index_q <= norm_index_q + 1'b1;
            state <= norm_last ? S_CPL : S_NORM_READ;
          end else begin
            state <= focus.stash ? S_NORM_WRITE : S_NORM_DATA;
          end
        end

        S_NORM_DATA: begin
          if (ctl_done) begin
            state <= S_NORM_WRITE;
          end
        end

        S_NORM_WRITE: begin
          norm_index_q <= norm_index_q + 1'b1;
          state <= norm_last ? S_CPL : S_NORM_READ;
        end

        S_TUPLE: begin
          if (tuple_bad(
                  cmd_q.acl_tuple.family, cmd_q.acl_tuple.src_len, cmd_q.acl_tuple.dst_len
              )) begin
            code_q <= ERR_BAD_FIELD;
          end else if (fill_q[cmd_q.acl_table] != '0) begin
            code_q <= ERR_TABLE_BUSY;
          end else begin
            tuple_q[cmd_q.acl_table] <= cmd_q.acl_tuple;
          end
          state <= S_CPL;
        end

        S_CPL: begin
          if (cmd.cpl_valid && cmd.cpl_ready) begin
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // Capture the command and the results of each read
  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      cmd_q <= cmd.cmd_data;
      cmd_q.acl_rule <= accepted_rule;
    end
    if (state == S_INS_START) begin
      field_bad_q <= rule_bad(cmd_q.acl_rule, table_tuple);
    end
    if ((state == S_INS_DIR) && dir_rd_valid) begin
      present_q <= dir_rd_data.present;
    end
    if (state == S_INS_HASH) begin
      home_bucket_q <= {hash_bucket1, hash_bucket0};
    end
    if (state == S_PATH_HASH) begin
      cur_bucket_q <= hash_alt_bucket;
    end
    if (state == S_DEL_DIR) begin
      dir_location_q <= dir_rd_data.location;
    end
    if ((state inside {S_INS_READ, S_PATH_READ, S_EXEC_DATA, S_DEL_DATA, S_NORM_DATA}) && ctl_done) begin
      words_q <= ctl_rd_data;
    end
  end

  // Count occupied slots per table and identifiers present
  always_ff @(posedge clk) begin
    if (rst) begin
      fill_q  <= '0;
      rules_q <= '0;
    end else if (fill_up) begin
      fill_q[fill_table] <= fill_q[fill_table] + 1'b1;
      rules_q <= rules_q + 1'b1;
    end else if (fill_down) begin
      fill_q[fill_table] <= fill_q[fill_table] - 1'b1;
      rules_q <= rules_q - 1'b1;
    end
  end

  // Mark the cycle in which each control-copy read returns
  always_ff @(posedge clk) begin
    if (rst) begin
      ctl_pending <= '0;
    end else begin
      ctl_pending[0] <= ctl_issue;
      for (int stage = 1; stage < ACL_CTL_RD_LAT; stage++) begin
        ctl_pending[stage] <= ctl_pending[stage-1];
      end
    end
  end

  assign ctl_done = ctl_pending[ACL_CTL_RD_LAT-1];

  // Count the cycles until the last bucket write lands in every copy
  always_ff @(posedge clk) begin
    if (rst) begin
      land_q <= '0;
    end else if (wr_en) begin
      land_q <= LAND_W'(ACL_WR_LAT - 1);
    end else if (land_q != '0) begin
      land_q <= land_q - 1'b1;
    end
  end

  assign landed = land_q <= LAND_W'(1);

  // Step the victim choice
  always_ff @(posedge clk) begin
    if (rst) begin
      lfsr <= LFSR_SEED;
    end else begin
      lfsr <= {lfsr[LFSR_W-2:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    end
  end

  gr_aclupd_hash u_hash (
      .clk     (clk),
      .rst     (rst),
      .start   (hash_start),
      .tuple   (table_tuple),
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

  gr_aclupd_ctl u_ctl (
      .clk      (clk),
      .rst      (rst),
      .rd_table (ctl_rd_table),
      .rd_en    (ctl_rd_en),
      .rd_bucket(ctl_rd_bucket),
      .rd_data  (ctl_rd_data),
      .wr_en    (wr_en),
      .wr_all   (wr_all),
      .wr_table (wr_table),
      .wr_way   (wr_way),
      .wr_bucket(wr_bucket),
      .wr_data  (wr_data)
  );

  gr_aclupd_stash u_stash (
      .clk       (clk),
      .rst       (rst),
      .stash     (tbl.stash),
      .wr_en     (stash_wr_en),
      .wr_table  (wr_table),
      .wr_index  (stash_wr_index),
      .wr_data   (stash_wr_data),
      .rd_table  (stash_rd_table),
      .rd_index  (stash_rd_index),
      .rd_data   (stash_rd_data),
      .free_any  (stash_free_any),
      .free_index(stash_free_index)
  );

  gr_aclupd_dir #(
      .WIDTH(DIR_W)
  ) u_dir (
      .clk      (clk),
      .rst      (rst),
      .init_done(dir_init_done),
      .rd_en    (dir_rd_en),
      .rd_id    (dir_rd_id),
      .rd_valid (dir_rd_valid),
      .rd_data  (dir_rd_data),
      .wr_en    (dir_wr_en),
      .wr_id    (dir_wr_id),
      .wr_data  (dir_wr_data)
  );

  gr_aclupd_stage #(
      .LOC_W(LOC_W)
  ) u_stage (
      .clk          (clk),
      .rst          (rst),
      .count        (stage_count),
      .full         (stage_full),
      .add          (stage_add),
      .add_void     (stage_add_void),
      .add_location (stage_add_location),
      .relocate     (stage_relocate),
      .relocate_from(src_location),
      .relocate_to  (dest_q),
      .clear        (stage_clear),
      .rd_index     (norm_index_q),
      .rd_void      (stage_rd_void),
      .rd_location  (stage_rd_location)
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
      .probe_way   (cur_way_q),
      .probe_bucket(hash_alt_bucket),
      .on_path     (on_path),
      .rd_index    (exec_index_q),
      .rd_way      (path_rd_way),
      .rd_bucket   (path_rd_bucket),
      .rd_slot     (path_rd_slot)
  );

endmodule
