// Cuckoo move proof

module gr_cuckoo_harness
  import gr_pkg::*;
#(
    parameter bit PRELOAD = 1'b0
) (
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input cmd_t cmd_data,
    input logic cpl_ready
);

  localparam int unsigned WAYS = 2;
  localparam int unsigned PRELOAD_COMMANDS = 9;

  typedef struct packed {
    slot_state_e          state;
    logic                 gen;
    logic [RULE_ID_W-1:0] id;
  } tag_t;

  typedef struct packed {
    logic                     valid;
    logic                     all;
    logic [ACL_TABLE_W-1:0]   table_index;
    logic                     way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    acl_bucket_t              data;
  } landing_t;

  gr_cmd_if cmd_if ();
  gr_acl_tbl_if tbl_if ();
  gr_csr_if csr_if ();

  gr_aclupd u_dut (
      .clk(clk),
      .rst(rst),
      .cmd(cmd_if.engine),
      .tbl(tbl_if.upd),
      .csr(csr_if.aclupd)
  );

  // Classifier's stash, written and read by the engine
  // The classifier's compares are not used here.
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash;

  /* verilator lint_off UNUSEDSIGNAL */
  gr_acl_pkg::acl_cand_t [ACL_TABLES-1:0][LANES-1:0][gr_acl_pkg::ACL_STASH_KEEP-1:0] stash_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_acl_stash_bank #(
      .RESETS(1)
  ) u_stash_bank (
      .clk          (clk),
      .rst          (rst),
      .wr_en        (tbl_if.stash_wr_en),
      .wr_table     (tbl_if.wr_table),
      .wr_index     (tbl_if.stash_wr_index),
      .wr_data      (tbl_if.stash_wr_data),
      .rd_en        (tbl_if.stash_rd_en),
      .rd_table     (tbl_if.stash_rd_table),
      .rd_index     (tbl_if.stash_rd_index),
      .rd_data      (tbl_if.stash_rd_data),
      .committed_gen(tbl_if.committed_gen),
      .key          ('0),
      .cand         (stash_cand)
  );

  // Read the entries of each table through the hierarchy
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_stash
    assign stash[table_index] = u_stash_bank.g_table[table_index].u_stash.entries;
  end

  logic started = 1'b0;
  cmd_t free_command;
  cmd_t command;
  logic command_valid;
  logic preloading;
  logic [3:0] preload_index;
  logic init_done_q;

  // Lane copies as tags, with arbitrary contents before the sweep
  tag_t bucket_tag[ACL_TABLES][WAYS][ACL_BUCKETS][ACL_SLOTS];
  tag_t stash_tag[ACL_TABLES][ACL_STASH];
  tag_t bucket_tag_q[ACL_TABLES][WAYS][ACL_BUCKETS][ACL_SLOTS];

  logic [ACL_RULES-1:0] held_rules;
  logic [ACL_RULES-1:0] visible_rules;
  logic [ACL_RULES-1:0] held_q;
  logic [ACL_RULES-1:0] visible_q;
  logic [ACL_RULES-1:0] staged_insert;
  logic [ACL_RULES-1:0] staged_delete;
  logic [ACL_RULES-1:0] exempt_next;
  logic [ACL_RULES-1:0] exempt_dispatch;
  logic [ACL_RULES-1:0] exempt_q;
  logic flight_valid;
  opcode_e flight_opcode;
  logic [RULE_ID_W-1:0] flight_id;
  logic dispatch;
  logic checking;
  logic moved;
  logic cmd_waiting;
  cmd_t cmd_waiting_data;

  // Bucket writes by the number of cycles since they were presented
  landing_t landing[ACL_WR_LAT];
  logic read_meets_write;

  function automatic tag_t tag_of(input acl_slot_t slot);
    return '{state: slot.state, gen: slot.gen, id: slot.rule.id};
  endfunction

  function automatic logic tag_visible(input tag_t tag, input logic gen);
    unique case (tag.state)
      SLOT_LIVE: return 1'b1;
      SLOT_INS: return tag.gen == gen;
      SLOT_DEL: return tag.gen != gen;
      default: return 1'b0;
    endcase
  endfunction

  // Keep the fields that the hash and the tuple check read
  // Ports are fixed at 0, which every tuple accepts, and the protocol keeps
  // one free bit. Fields that no check reads are 0.
  // After the opening only the identifier, the VRF and the source bits stay
  // free, and the tuple is the opening's.
  always_comb begin
    free_command = '0;
    free_command.opcode = cmd_data.opcode;
    free_command.acl_table = cmd_data.acl_table;
    free_command.acl_rule.id = cmd_data.acl_rule.id;
    free_command.acl_rule.vrf = cmd_data.acl_rule.vrf;
    free_command.acl_rule.src = cmd_data.acl_rule.src;
    if (PRELOAD) begin
      free_command.acl_tuple.family = FAMILY_V4;
      free_command.acl_tuple.src_len = LEN_W'(2);
      free_command.acl_rule.family = FAMILY_V4;
      free_command.acl_rule.src_len = LEN_W'(2);
      free_command.acl_rule.src[ADDR_W-1:2] = '0;
    end else begin
      free_command.acl_tuple = cmd_data.acl_tuple;
      free_command.acl_rule.family = cmd_data.acl_rule.family;
      free_command.acl_rule.src_len = cmd_data.acl_rule.src_len;
      free_command.acl_rule.dst = cmd_data.acl_rule.dst;
      free_command.acl_rule.dst_len = cmd_data.acl_rule.dst_len;
      free_command.acl_rule.protocol[0] = cmd_data.acl_rule.protocol[0];
      free_command.acl_rule.protocol_any = cmd_data.acl_rule.protocol_any;
    end
  end

  // Fixed opening that makes table 0 move rules
  // Under the tuple IPv4 /2 source, VRF 0 with source 0 hashes to bucket 0
  // of both ways and source 1 to bucket 1 of way 0 and bucket 0 of way 1.
  // Four rules are committed and two more staged, which fills the six
  // slots, so the seventh insert has to move rules and ends in the stash.
  // The commit comes after four inserts because the small set stages four
  // changes. The opening runs without backpressure, which lets the bound
  // reach past the moves.
  function automatic cmd_t preload_command(input int unsigned index);
    cmd_t preload;
    preload = '0;
    preload.acl_tuple.family = FAMILY_V4;
    preload.acl_tuple.src_len = LEN_W'(2);
    preload.acl_rule.family = FAMILY_V4;
    preload.acl_rule.src_len = LEN_W'(2);
    preload.acl_rule.id = RULE_ID_W'((index < 5) ? index - 1 : index - 2);
    unique case (index)
      0: preload.opcode = OP_ACL_TUPLE;
      5: preload.opcode = OP_ACL_COMMIT;
      default: preload.opcode = OP_ACL_INSERT;
    endcase
    if ((index == 3) || (index == 4) || (index == 8)) begin
      preload.acl_rule.src = ADDR_W'(1);
    end
    return preload;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      preload_index <= '0;
    end else if (preloading && cmd_if.cmd_ready) begin
      preload_index <= preload_index + 1'b1;
    end
  end

  assign preloading = PRELOAD && (int'(preload_index) < PRELOAD_COMMANDS);
  assign command = preloading ? preload_command(int'(preload_index)) : free_command;
  assign command_valid = preloading || cmd_valid;

  assign cmd_if.cmd_valid = command_valid;
  assign cmd_if.cmd_data = command;
  assign cmd_if.cpl_ready = preloading || cpl_ready;
  assign dispatch = command_valid && cmd_if.cmd_ready;

  // Register block stand-in
  always_ff @(posedge clk) begin
    if (rst) begin
      csr_if.init_done <= 1'b0;
    end else begin
      csr_if.init_done <= csr_if.acl_init_done;
    end
  end

  assign csr_if.hash_seed = '0;
  assign csr_if.hash_rotate = '0;
  assign csr_if.pool_init_done = 1'b1;
  assign csr_if.nhop_init_done = 1'b1;
  assign csr_if.alloc_init_done = 1'b1;
  assign csr_if.cnt_init_done = 1'b1;
  assign csr_if.node_used = '0;
  assign csr_if.run_used = '0;
  assign csr_if.limbo_used = '0;
  assign csr_if.epoch_inflight = '0;

  // Start in reset, then leave reset for good
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  // Legal commands, held until taken
  always_comb begin
    if (command_valid) begin
      assume (command.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_COMMIT,
                                     OP_ACL_DISCARD, OP_ACL_TUPLE});
    end
  end

  always_ff @(posedge clk) begin
    cmd_waiting <= !rst && command_valid && !cmd_if.cmd_ready;
    cmd_waiting_data <= command;
  end

  always_comb begin
    if (started && cmd_waiting && !preloading) begin
      assume (command_valid && (command == cmd_waiting_data));
    end
  end

  // Follow the bucket writes, which land ACL_WR_LAT cycles after they are presented
  assign landing[0] = '{
      valid: tbl_if.wr_en,
      all: tbl_if.wr_all,
      table_index: tbl_if.wr_table,
      way: tbl_if.wr_way,
      bucket: tbl_if.wr_bucket,
      data: tbl_if.wr_data
  };

  for (genvar stage = 1; stage < ACL_WR_LAT; stage++) begin : g_landing
    always_ff @(posedge clk) begin
      if (rst) begin
        landing[stage] <= '0;
      end else begin
        landing[stage] <= landing[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (landing[ACL_WR_LAT-1].valid) begin
      for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (landing[ACL_WR_LAT-1].all
              || ((table_index == int'(landing[ACL_WR_LAT-1].table_index))
                  && (way == int'(landing[ACL_WR_LAT-1].way)))) begin
            for (int slot = 0; slot < ACL_SLOTS; slot++) begin
              bucket_tag[table_index][way][landing[ACL_WR_LAT-1].bucket][slot] <=
                  tag_of(landing[ACL_WR_LAT-1].data[slot]);
            end
          end
        end
      end
    end
  end

  // A control-copy read of a bucket whose write is presented but not landed
  always_comb begin
    read_meets_write = 1'b0;
    for (int stage = 1; stage < ACL_WR_LAT; stage++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (landing[stage].valid && !landing[stage].all && u_dut.request.ctl_rd_en[way]
            && (landing[stage].table_index == u_dut.request.ctl_rd_table)
            && (int'(landing[stage].way) == way)
            && (landing[stage].bucket == u_dut.request.ctl_rd_bucket[way])) begin
          read_meets_write = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        stash_tag[table_index][entry] = tag_of(stash[table_index][entry]);
      end
    end
  end

  // Rules held and visible in this cycle
  always_comb begin
    held_rules = '0;
    visible_rules = '0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
          for (int slot = 0; slot < ACL_SLOTS; slot++) begin
            if (bucket_tag[table_index][way][bucket][slot].state != SLOT_FREE) begin
              held_rules[bucket_tag[table_index][way][bucket][slot].id] = 1'b1;
            end
            if (tag_visible(bucket_tag[table_index][way][bucket][slot], tbl_if.committed_gen)) begin
              visible_rules[bucket_tag[table_index][way][bucket][slot].id] = 1'b1;
            end
          end
        end
      end
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        if (stash_tag[table_index][entry].state != SLOT_FREE) begin
          held_rules[stash_tag[table_index][entry].id] = 1'b1;
        end
        if (tag_visible(stash_tag[table_index][entry], tbl_if.committed_gen)) begin
          visible_rules[stash_tag[table_index][entry].id] = 1'b1;
        end
      end
    end
  end

  // Subjects of a delete, commit or discard, exempt until the next command
  always_comb begin
    unique case (command.opcode)
      OP_ACL_DELETE: exempt_dispatch = ACL_RULES'(1) << command.acl_rule.id;
      OP_ACL_COMMIT: exempt_dispatch = staged_delete;
      OP_ACL_DISCARD: exempt_dispatch = staged_insert;
      default: exempt_dispatch = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      staged_insert <= '0;
      staged_delete <= '0;
      exempt_next <= '0;
      flight_valid <= 1'b0;
      flight_opcode <= OP_ACL_COMMIT;
      flight_id <= '0;
    end else begin
      if (dispatch) begin
        flight_valid <= 1'b1;
        flight_opcode <= command.opcode;
        flight_id <= command.acl_rule.id;
        exempt_next <= exempt_dispatch;
      end
      if (flight_valid && cmd_if.cpl_valid && cmd_if.cpl_ready) begin
        flight_valid <= 1'b0;
        if (cmd_if.cpl_data.code == ERR_NONE) begin
          unique case (flight_opcode)
            OP_ACL_INSERT: staged_insert[flight_id] <= 1'b1;
            OP_ACL_DELETE: begin
              if (staged_insert[flight_id]) begin
                staged_insert[flight_id] <= 1'b0;
              end else begin
                staged_delete[flight_id] <= 1'b1;
              end
            end
            OP_ACL_COMMIT, OP_ACL_DISCARD: begin
              staged_insert <= '0;
              staged_delete <= '0;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Previous cycle's sets
  always_ff @(posedge clk) begin
    held_q <= held_rules;
    visible_q <= visible_rules;
    exempt_q <= exempt_next | (dispatch ? exempt_dispatch : '0);
    init_done_q <= !rst && csr_if.acl_init_done;
    bucket_tag_q <= bucket_tag;
  end

  assign checking = started && !rst && csr_if.acl_init_done && init_done_q;

  always_comb begin
    if (checking) begin
      rule_stays_visible : assert ((visible_q & ~exempt_q & ~visible_rules) == '0);
      moved_rule_stays_held : assert ((held_q & ~exempt_q & ~held_rules) == '0);
    end
  end

  // A bucket slot gives up a rule that is still held elsewhere
  always_comb begin
    moved = 1'b0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int bucket = 0; bucket < ACL_BUCKETS; bucket++) begin
          for (int slot = 0; slot < ACL_SLOTS; slot++) begin
            if ((bucket_tag_q[table_index][way][bucket][slot].state == SLOT_LIVE)
                && (bucket_tag[table_index][way][bucket][slot].id
                    != bucket_tag_q[table_index][way][bucket][slot].id)
                && (bucket_tag[table_index][way][bucket][slot].state != SLOT_FREE)
                && held_rules[bucket_tag_q[table_index][way][bucket][slot].id]) begin
              moved = 1'b1;
            end
          end
        end
      end
    end
  end

`ifdef GR_COVER
  always_comb begin
    if (checking) begin
      init_reached : cover (1'b1);
      insert_done : cover (flight_valid && cmd_if.cpl_valid && cmd_if.cpl_ready
                           && (flight_opcode == OP_ACL_INSERT)
                           && (cmd_if.cpl_data.code == ERR_NONE));
      live_rule_moved : cover (moved);
      write_lands_after_read : cover (read_meets_write);
    end
  end
`endif

endmodule
