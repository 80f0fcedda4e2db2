// ACL rule engine

module gr_aclupd
  import gr_pkg::*;
  import gr_aclupd_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,
          gr_cmd_if.engine  cmd,
          gr_acl_tbl_if.upd tbl,
          gr_csr_if.aclupd  csr
);

  localparam int unsigned FILL_W = $clog2(2 * ACL_BUCKETS * ACL_SLOTS + ACL_STASH + 1);
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam int unsigned LAND_W = $clog2(ACL_WR_LAT + 1);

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

  state_e                                         state;
  // Route and next-hop fields of the command are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                                           cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_rule_t                                      accepted_rule;
  error_e                                         code_q;
  logic                                           no_change_q;
  logic                                           init_done_q;
  logic          [ ACL_BUCKET_AW-1:0]             sweep_bucket;
  logic                                           committed_gen_q;
  acl_tuple_t    [    ACL_TABLES-1:0]             tuple_q;
  logic          [    ACL_TABLES-1:0][FILL_W-1:0] fill_q;
  logic          [       RULE_ID_W:0]             rules_q;
  logic                                           tuple_load;
  logic          [        LFSR_W-1:0]             lfsr;
  logic                                           cmd_fire;
  acl_tuple_t                                     table_tuple;
  acl_slot_t                                      new_slot;
  acl_bucket_t   [               1:0]             words_q;
  logic                                           insert_step;

  // Insert and path search
  logic                                           field_bad_q;
  logic                                           present_q;
  logic                                           cur_way_q;
  logic                                           hash_done;
  logic                                           home_has_free;
  logic                                           home_way;
  logic          [ ACL_BUCKET_AW-1:0]             cur_bucket;
  logic          [    ACL_SLOT_W-1:0]             cur_free_slot;
  logic          [ PATH_LENGTH_W-1:0]             path_length;
  logic                                           path_end_free;
  logic                                           path_end_stash;

  // Path execution
  logic          [  PATH_INDEX_W-1:0]             exec_index_q;
  logic                                           exec_new_q;
  location_t                                      dest_q;
  location_t                                      src_location;

  // Delete and normalization
  location_t                                      dir_location_q;
  logic          [ STAGE_INDEX_W-1:0]             norm_index_q;
  slot_state_e                                    focus_state;
  logic                                           norm_last;
  // Observed by the cover module
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           norm_change;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests of the step and the control copy
  step_request_t                                  request;
  logic          [ACL_CTL_RD_LAT-1:0]             ctl_pending;
  logic                                           ctl_done;
  logic          [        LAND_W-1:0]             land_q;
  logic                                           landed;
  acl_bucket_t   [               1:0]             ctl_rd_data;

  // Bucket write to every copy
  logic                                           wr_en;
  logic                                           wr_all;
  logic          [ ACL_BUCKET_AW-1:0]             wr_bucket;

  // Stash
  logic                                           stash_rd_en;
  logic          [   ACL_TABLE_W-1:0]             stash_rd_table;
  logic          [   ACL_STASH_W-1:0]             stash_rd_index;
  slot_state_e                                    stash_rd_state;
  logic                                           stash_free_any;
  logic          [   ACL_STASH_W-1:0]             stash_free_index;

  // Directory
  logic                                           dir_init_done;
  logic                                           dir_rd_valid;
  dir_entry_t                                     dir_rd_data;

  // Staged list
  logic          [ STAGE_COUNT_W-1:0]             stage_count;
  logic                                           stage_full;
  logic                                           stage_rd_void;
  location_t                                      stage_rd_location;

  // Executed path, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           move_valid;
  logic                                           move_src_valid;
  logic                                           move_dst_occupied;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_aclupd_req_if insert_req ();
  gr_aclupd_req_if norm_req ();

  // Spread the reset copies over the register groups and submodules
  // Copies 0 to 4 reset the sequencer, the counts and timers, the insert
  // search, the directory and the sweep counter. The tuples, fill counts,
  // control copy, stash and staged list follow.
  localparam int unsigned SWEEP_RESET = 4;
  localparam int unsigned TUPLE_RESET = 5;
  localparam int unsigned FILL_RESET = TUPLE_RESET + ACL_TABLES;
  localparam int unsigned CTL_RESET = FILL_RESET + (ACL_TABLES + 1) / 2;
  localparam int unsigned STASH_RESET = CTL_RESET + ACLUPD_CTL_RESETS;
  localparam int unsigned STAGE_RESET = STASH_RESET + ACLUPD_STASH_RESETS;

  logic [ACLUPD_RESETS-1:0] group_rst;

  for (genvar group = 0; group < ACLUPD_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  assign cmd_fire = cmd.cmd_valid && cmd.cmd_ready;
  assign table_tuple = tuple_q[cmd_q.acl_table];
  assign new_slot = '{state: SLOT_INS, gen: ~committed_gen_q, rule: cmd_q.acl_rule};

  // Handshakes
  // Gate both with rst, because the state reads idle or complete in the
  // first reset cycle and no transfer may happen while reset is asserted.
  // Hold the completion until the last bucket or stash write lands, so
  // that a lookup after the completion sees every change of the command.
  assign cmd.cmd_ready = (state == S_IDLE) && !group_rst[0];
  assign cmd.cpl_valid = (state == S_CPL) && landed && !group_rst[0];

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
  assign tbl.wr_table = request.wr_table;
  assign tbl.wr_way = request.wr_way;
  assign tbl.wr_bucket = wr_bucket;
  assign tbl.wr_data = request.wr_data;
  assign tbl.stash_wr_en = request.stash_wr_en;
  assign tbl.stash_wr_index = request.stash_wr_index;
  assign tbl.stash_wr_data = request.stash_wr_data;
  assign tbl.stash_rd_en = stash_rd_en;
  assign tbl.stash_rd_table = stash_rd_table;
  assign tbl.stash_rd_index = stash_rd_index;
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

  // Take the ports of the step from its unit
  assign insert_step = state inside {S_INS_START, S_INS_DIR, S_INS_HASH, S_INS_READ, S_INS_PICK,
      S_PATH_HASH, S_PATH_READ, S_PATH_PICK, S_EXEC_READ, S_EXEC_DATA, S_EXEC_WRITE};

  assign request = insert_step ? insert_req.request : norm_req.request;
  assign stash_rd_en = insert_step ? insert_req.stash_rd_en : norm_req.stash_rd_en;
  assign stash_rd_table = insert_step ? insert_req.stash_rd_table : norm_req.stash_rd_table;
  assign stash_rd_index = insert_step ? insert_req.stash_rd_index : norm_req.stash_rd_index;

  // Write every table and way of one bucket during the sweep
  assign wr_en = (state == S_SWEEP) || request.wr_en;
  assign wr_all = state == S_SWEEP;
  always_comb begin
    wr_bucket = request.wr_bucket;
    if (state == S_SWEEP) begin
      wr_bucket = sweep_bucket;
    end
  end

  // Sequence each command
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      state <= S_SWEEP;
      init_done_q <= 1'b0;
      committed_gen_q <= 1'b0;
      code_q <= ERR_NONE;
      no_change_q <= 1'b0;
      exec_new_q <= 1'b0;
      exec_index_q <= '0;
      norm_index_q <= '0;
      cur_way_q <= 1'b0;
    end else begin
      unique case (state)
        S_SWEEP: begin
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
          if (home_has_free) begin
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
          if (path_end_free) begin
            state <= S_EXEC_READ;
          end else if (path_end_stash) begin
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
            state <= S_DEL_DATA;
          end
        end

        S_DEL_DATA: begin
          if (ctl_done) begin
            state <= S_DEL_DECIDE;
          end
        end

        S_DEL_DECIDE: begin
          if (focus_state == SLOT_DEL || focus_state == SLOT_FREE) begin
            code_q <= ERR_NOT_FOUND;
          end else if (stage_full) begin
            code_q <= ERR_STAGE_FULL;
          end
          state <= S_CPL;
        end

        // The generation flips once, before any slot is rewritten. The
        // staged bucket and stash writes have landed by then, because the
        // command before the commit held its completion until they had.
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
            state <= S_NORM_DATA;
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

  // Step through the buckets of the initial sweep
  always_ff @(posedge clk) begin
    if (group_rst[SWEEP_RESET]) begin
      sweep_bucket <= '0;
    end else if (state == S_SWEEP) begin
      sweep_bucket <= sweep_bucket + 1'b1;
    end
  end

  // Pick the destination of each move
  // The registers hold no reset value and take no reset term, so that the
  // reset copy of the sequencer reaches no hold logic.
  always_ff @(posedge clk) begin
    if (state == S_PATH_PICK) begin
      dest_q <= '0;
      dest_q.table_id <= cmd_q.acl_table;
      if (path_end_free) begin
        dest_q.way <= cur_way_q;
        dest_q.bucket <= cur_bucket;
        dest_q.index <= INDEX_W'(cur_free_slot);
      end else if (path_end_stash) begin
        dest_q.stash <= 1'b1;
        dest_q.index <= INDEX_W'(stash_free_index);
      end
    end else if ((state == S_EXEC_WRITE) && !exec_new_q) begin
      dest_q <= src_location;
    end
  end

  // Load a table's tuple
  assign tuple_load = (state == S_TUPLE)
      && !tuple_bad(cmd_q.acl_tuple.family, cmd_q.acl_tuple.src_len, cmd_q.acl_tuple.dst_len)
      && (fill_q[cmd_q.acl_table] == '0);

  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_tuple
    always_ff @(posedge clk) begin
      if (group_rst[TUPLE_RESET+table_index]) begin
        tuple_q[table_index] <= '0;
      end else if (tuple_load && (cmd_q.acl_table == ACL_TABLE_W'(table_index))) begin
        tuple_q[table_index] <= cmd_q.acl_tuple;
      end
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
    if (state == S_DEL_DIR) begin
      dir_location_q <= dir_rd_data.location;
    end
    if ((state inside {S_INS_READ, S_PATH_READ, S_EXEC_DATA, S_DEL_DATA, S_NORM_DATA}) && ctl_done) begin
      words_q <= ctl_rd_data;
    end
  end

  // Count identifiers present
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      rules_q <= '0;
    end else if (request.fill_up) begin
      rules_q <= rules_q + 1'b1;
    end else if (request.fill_down) begin
      rules_q <= rules_q - 1'b1;
    end
  end

  // Count occupied slots per table
  // Two tables' counts share a reset copy.
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_fill
    logic table_hit;

    assign table_hit = (request.fill_table == ACL_TABLE_W'(table_index));

    always_ff @(posedge clk) begin
      if (group_rst[FILL_RESET+table_index/2]) begin
        fill_q[table_index] <= '0;
      end else if (request.fill_up && table_hit) begin
        fill_q[table_index] <= fill_q[table_index] + 1'b1;
      end else if (request.fill_down && table_hit) begin
        fill_q[table_index] <= fill_q[table_index] - 1'b1;
      end
    end
  end

  // Mark the cycle in which each control-copy read returns
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      ctl_pending <= '0;
    end else begin
      ctl_pending[0] <= request.ctl_issue;
      for (int stage = 1; stage < ACL_CTL_RD_LAT; stage++) begin
        ctl_pending[stage] <= ctl_pending[stage-1];
      end
    end
  end

  assign ctl_done = ctl_pending[ACL_CTL_RD_LAT-1];

  // Count the cycles until the last bucket or stash write lands
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      land_q <= '0;
    end else if (wr_en || request.stash_wr_en) begin
      land_q <= LAND_W'(ACL_WR_LAT - 1);
    end else if (land_q != '0) begin
      land_q <= land_q - 1'b1;
    end
  end

  assign landed = land_q <= LAND_W'(1);

  // Step the victim choice
  always_ff @(posedge clk) begin
    if (group_rst[2]) begin
      lfsr <= LFSR_SEED;
    end else begin
      lfsr <= {lfsr[LFSR_W-2:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    end
  end

  gr_aclupd_insert u_insert (
      .clk              (clk),
      .rst              (group_rst[2]),
      .state            (state),
      .table_id         (cmd_q.acl_table),
      .tuple            (table_tuple),
      .new_slot         (new_slot),
      .field_bad        (field_bad_q),
      .present          (present_q),
      .stage_full       (stage_full),
      .words            (words_q),
      .cur_way          (cur_way_q),
      .pick_start       (lfsr[CANDIDATE_W-1:0]),
      .exec_index       (exec_index_q),
      .exec_new         (exec_new_q),
      .dest             (dest_q),
      .stash_rd_state   (stash_rd_state),
      .req              (insert_req.unit),
      .hash_done        (hash_done),
      .home_has_free    (home_has_free),
      .home_way         (home_way),
      .cur_bucket       (cur_bucket),
      .cur_free_slot    (cur_free_slot),
      .path_length      (path_length),
      .path_end_free    (path_end_free),
      .path_end_stash   (path_end_stash),
      .src_location     (src_location),
      .move_valid       (move_valid),
      .move_src_valid   (move_src_valid),
      .move_dst_occupied(move_dst_occupied)
  );

  gr_aclupd_norm u_norm (
      .state            (state),
      .table_id         (cmd_q.acl_table),
      .rule_id          (cmd_q.acl_rule.id),
      .commit           (cmd_q.opcode == OP_ACL_COMMIT),
      .committed_gen    (committed_gen_q),
      .stage_full       (stage_full),
      .words            (words_q),
      .dir_rd_valid     (dir_rd_valid),
      .dir_rd_data      (dir_rd_data),
      .dir_location     (dir_location_q),
      .stage_count      (stage_count),
      .norm_index       (norm_index_q),
      .stage_rd_void    (stage_rd_void),
      .stage_rd_location(stage_rd_location),
      .stash_rd_data    (tbl.stash_rd_data),
      .req              (norm_req.unit),
      .focus_state      (focus_state),
      .norm_change      (norm_change),
      .norm_last        (norm_last)
  );

  gr_aclupd_ctl #(
      .RESETS(ACLUPD_CTL_RESETS)
  ) u_ctl (
      .clk      (clk),
      .rst      (group_rst[CTL_RESET+:ACLUPD_CTL_RESETS]),
      .rd_table (request.ctl_rd_table),
      .rd_en    (request.ctl_rd_en),
      .rd_bucket(request.ctl_rd_bucket),
      .rd_data  (ctl_rd_data),
      .wr_en    (wr_en),
      .wr_all   (wr_all),
      .wr_table (request.wr_table),
      .wr_way   (request.wr_way),
      .wr_bucket(wr_bucket),
      .wr_data  (request.wr_data)
  );

  gr_aclupd_stash #(
      .RESETS(ACLUPD_STASH_RESETS)
  ) u_stash (
      .clk       (clk),
      .rst       (group_rst[STASH_RESET+:ACLUPD_STASH_RESETS]),
      .wr_en     (request.stash_wr_en),
      .wr_table  (request.wr_table),
      .wr_index  (request.stash_wr_index),
      .wr_state  (request.stash_wr_data.state),
      .rd_table  (stash_rd_table),
      .rd_index  (stash_rd_index),
      .rd_state  (stash_rd_state),
      .free_any  (stash_free_any),
      .free_index(stash_free_index)
  );

  gr_aclupd_dir #(
      .WIDTH(DIR_W)
  ) u_dir (
      .clk      (clk),
      .rst      (group_rst[3]),
      .init_done(dir_init_done),
      .rd_en    (request.dir_rd_en),
      .rd_id    (request.dir_rd_id),
      .rd_valid (dir_rd_valid),
      .rd_data  (dir_rd_data),
      .wr_en    (request.dir_wr_en),
      .wr_id    (request.dir_wr_id),
      .wr_data  (request.dir_wr_data)
  );

  gr_aclupd_stage #(
      .LOC_W (LOC_W),
      .RESETS(ACLUPD_STAGE_RESETS)
  ) u_stage (
      .clk          (clk),
      .rst          (group_rst[STAGE_RESET+:ACLUPD_STAGE_RESETS]),
      .count        (stage_count),
      .full         (stage_full),
      .add          (request.stage_add),
      .add_void     (request.stage_add_void),
      .add_location (request.stage_add_location),
      .relocate     (request.stage_relocate),
      .relocate_from(src_location),
      .relocate_to  (dest_q),
      .clear        (request.stage_clear),
      .rd_index     (norm_index_q),
      .rd_void      (stage_rd_void),
      .rd_location  (stage_rd_location)
  );

endmodule
