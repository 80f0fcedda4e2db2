// Cuckoo move assertions

module gr_cuckoo_sva
  import gr_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       init_done,
    input logic                                       cmd_valid,
    input logic                                       cmd_ready,
    input cmd_t                                       cmd_data,
    input logic                                       cpl_valid,
    input logic                                       cpl_ready,
    input cpl_t                                       cpl_data,
    input logic                                       wr_en,
    input logic                                       wr_all,
    input logic      [           ACL_TABLE_W-1:0]     wr_table,
    input logic                                       wr_way,
    input logic      [         ACL_BUCKET_AW-1:0]     wr_bucket,
    input acl_bucket_t                                wr_data,
    input logic                                       stash_wr_en,
    input logic      [           ACL_STASH_W-1:0]     stash_wr_index,
    input acl_slot_t                                  stash_wr_data,
    input logic                                       committed_gen
);

  localparam int unsigned WAYS = 2;
  localparam int unsigned COUNT_W = 8;

  typedef struct packed {
    slot_state_e          state;
    logic                 gen;
    logic [RULE_ID_W-1:0] id;
  } tag_t;

  // Identifier, state and generation of every slot as the lanes see it
  tag_t bucket_tag[ACL_TABLES][WAYS][ACL_BUCKETS][ACL_SLOTS];
  tag_t stash_tag[ACL_TABLES][ACL_STASH];
  logic gen_seen;
  logic [COUNT_W-1:0] held_count[ACL_RULES];
  logic [COUNT_W-1:0] visible_count[ACL_RULES];

  // Bucket writes on their way to the lane copies, landing ACL_WR_LAT
  // cycles after they are presented
  typedef struct packed {
    logic                     valid;
    logic                     all;
    logic [ACL_TABLE_W-1:0]   table_index;
    logic                     way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    acl_bucket_t              data;
  } landing_t;

  landing_t landing[ACL_WR_LAT];

  // Stash writes on their way to the classifier's stash, landing with the
  // bucket writes
  typedef struct packed {
    logic                   valid;
    logic [ACL_TABLE_W-1:0] table_index;
    logic [ACL_STASH_W-1:0] entry;
    acl_slot_t              data;
  } stash_landing_t;

  stash_landing_t stash_landing[ACL_WR_LAT];

  // Command bookkeeping
  logic [ACL_RULES-1:0] staged_insert;
  logic [ACL_RULES-1:0] staged_delete;
  logic [ACL_RULES-1:0] exempt_next;
  logic [ACL_RULES-1:0] exempt_dispatch;
  logic flight_valid;
  opcode_e flight_opcode;
  logic [RULE_ID_W-1:0] flight_id;

  // Published sets, one cycle behind the lanes
  logic [ACL_RULES-1:0] held_rules;
  logic [ACL_RULES-1:0] visible_rules;
  logic [ACL_RULES-1:0] exempt_rules;
  logic active;
  logic active_q;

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

  // Move one slot's contribution from its old tag to its new one
  task automatic retag(input tag_t old_tag, input tag_t new_tag);
    if (old_tag.state != SLOT_FREE) begin
      held_count[old_tag.id] = held_count[old_tag.id] - 1'b1;
    end
    if (tag_visible(old_tag, gen_seen)) begin
      visible_count[old_tag.id] = visible_count[old_tag.id] - 1'b1;
    end
    if (new_tag.state != SLOT_FREE) begin
      held_count[new_tag.id] = held_count[new_tag.id] + 1'b1;
    end
    if (tag_visible(new_tag, gen_seen)) begin
      visible_count[new_tag.id] = visible_count[new_tag.id] + 1'b1;
    end
  endtask

  task automatic write_tags(input int unsigned table_index, input int unsigned way,
                            input int unsigned bucket, input acl_bucket_t data);
    tag_t new_tag;
    for (int unsigned slot = 0; slot < ACL_SLOTS; slot++) begin
      new_tag = tag_of(data[slot]);
      if (new_tag != bucket_tag[table_index][way][bucket][slot]) begin
        retag(bucket_tag[table_index][way][bucket][slot], new_tag);
        bucket_tag[table_index][way][bucket][slot] = new_tag;
      end
    end
  endtask

  // Recount every slot after a generation change
  task automatic recount();
    foreach (visible_count[id]) begin
      visible_count[id] = '0;
    end
    foreach (bucket_tag[table_index, way, bucket, slot]) begin
      if (tag_visible(bucket_tag[table_index][way][bucket][slot], gen_seen)) begin
        visible_count[bucket_tag[table_index][way][bucket][slot].id] += 1'b1;
      end
    end
    foreach (stash_tag[table_index, entry]) begin
      if (tag_visible(stash_tag[table_index][entry], gen_seen)) begin
        visible_count[stash_tag[table_index][entry].id] += 1'b1;
      end
    end
  endtask

  function automatic logic [ACL_RULES-1:0] id_bit(input logic [RULE_ID_W-1:0] id);
    return ACL_RULES'(1) << id;
  endfunction

  initial begin
    foreach (bucket_tag[table_index, way, bucket, slot]) begin
      bucket_tag[table_index][way][bucket][slot] = '0;
    end
    foreach (stash_tag[table_index, entry]) begin
      stash_tag[table_index][entry] = '0;
    end
    foreach (held_count[id]) begin
      held_count[id] = '0;
      visible_count[id] = '0;
    end
    gen_seen = 1'b0;
    foreach (landing[stage]) begin
      landing[stage] = '0;
    end
    foreach (stash_landing[stage]) begin
      stash_landing[stage] = '0;
    end
  end

  // Follow the lane copies, the stash and the generation
  always @(posedge clk) begin
    logic [ACL_RULES-1:0] held_now;
    logic [ACL_RULES-1:0] visible_now;
    tag_t new_tag;
    landing_t write;
    stash_landing_t stash_write;

    // Apply the write that lands now
    write = landing[ACL_WR_LAT-1];
    for (int stage = ACL_WR_LAT - 1; stage > 0; stage--) begin
      landing[stage] = landing[stage-1];
    end
    if (write.valid) begin
      for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          if (write.all || ((table_index == int'(write.table_index))
                            && (way == int'(write.way)))) begin
            write_tags(table_index, way, int'(write.bucket), write.data);
          end
        end
      end
    end

    // Apply the stash write that lands now
    // Reset frees every stash entry and drops the writes on their way.
    stash_write = stash_landing[ACL_WR_LAT-1];
    for (int stage = ACL_WR_LAT - 1; stage > 0; stage--) begin
      stash_landing[stage] = stash_landing[stage-1];
    end
    if (rst) begin
      foreach (stash_landing[stage]) begin
        stash_landing[stage] = '0;
      end
      for (int unsigned table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int unsigned entry = 0; entry < ACL_STASH; entry++) begin
          new_tag = stash_tag[table_index][entry];
          new_tag.state = SLOT_FREE;
          if (new_tag != stash_tag[table_index][entry]) begin
            retag(stash_tag[table_index][entry], new_tag);
            stash_tag[table_index][entry] = new_tag;
          end
        end
      end
    end else if (stash_write.valid) begin
      new_tag = tag_of(stash_write.data);
      if (new_tag != stash_tag[stash_write.table_index][stash_write.entry]) begin
        retag(stash_tag[stash_write.table_index][stash_write.entry], new_tag);
        stash_tag[stash_write.table_index][stash_write.entry] = new_tag;
      end
    end

    // Apply this cycle's generation
    if (committed_gen != gen_seen) begin
      gen_seen = committed_gen;
      recount();
    end
    landing[0] = '{
        valid: (wr_en === 1'b1) && (wr_all || (int'(wr_bucket) < ACL_BUCKETS)),
        all: wr_all,
        table_index: wr_table,
        way: wr_way,
        bucket: wr_bucket,
        data: wr_data
    };
    stash_landing[0] = '{
        valid: !rst && (stash_wr_en === 1'b1),
        table_index: wr_table,
        entry: stash_wr_index,
        data: stash_wr_data
    };

    for (int unsigned id = 0; id < ACL_RULES; id++) begin
      held_now[id] = held_count[id] != '0;
      visible_now[id] = visible_count[id] != '0;
    end
    held_rules <= held_now;
    visible_rules <= visible_now;
  end

  // Exempt the subject of a delete, commit or discard until the next command
  always_comb begin
    unique case (cmd_data.opcode)
      OP_ACL_DELETE: exempt_dispatch = id_bit(cmd_data.acl_rule.id);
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
    end else begin
      if (cmd_valid && cmd_ready) begin
        flight_valid <= 1'b1;
        flight_opcode <= cmd_data.opcode;
        flight_id <= cmd_data.acl_rule.id;
        exempt_next <= exempt_dispatch;
      end
      if (flight_valid && cpl_valid && cpl_ready) begin
        flight_valid <= 1'b0;
        if (cpl_data.code == ERR_NONE) begin
          unique case (flight_opcode)
            OP_ACL_INSERT: staged_insert <= staged_insert | id_bit(flight_id);
            OP_ACL_DELETE: begin
              if (staged_insert[flight_id]) begin
                staged_insert <= staged_insert & ~id_bit(flight_id);
              end else begin
                staged_delete <= staged_delete | id_bit(flight_id);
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

  assign active = !rst && init_done;

  // Line the exemptions up with the published sets
  always_ff @(posedge clk) begin
    exempt_rules <= exempt_next | ((cmd_valid && cmd_ready) ? exempt_dispatch : '0);
    active_q <= active;
  end

  rule_stays_visible :
  assert property (@(posedge clk) disable iff (!active || !active_q || !$past(active_q))
      (($past(visible_rules) & ~$past(exempt_rules) & ~visible_rules) == '0));

  moved_rule_stays_held :
  assert property (@(posedge clk) disable iff (!active || !active_q || !$past(active_q))
      (($past(held_rules) & ~$past(exempt_rules) & ~held_rules) == '0));

endmodule

bind gr_aclupd gr_cuckoo_sva u_cuckoo_sva (
    .clk           (clk),
    .rst           (rst),
    .init_done     (csr.acl_init_done),
    .cmd_valid     (cmd.cmd_valid),
    .cmd_ready     (cmd.cmd_ready),
    .cmd_data      (cmd.cmd_data),
    .cpl_valid     (cmd.cpl_valid),
    .cpl_ready     (cmd.cpl_ready),
    .cpl_data      (cmd.cpl_data),
    .wr_en         (tbl.wr_en),
    .wr_all        (tbl.wr_all),
    .wr_table      (tbl.wr_table),
    .wr_way        (tbl.wr_way),
    .wr_bucket     (tbl.wr_bucket),
    .wr_data       (tbl.wr_data),
    .stash_wr_en   (tbl.stash_wr_en),
    .stash_wr_index(tbl.stash_wr_index),
    .stash_wr_data (tbl.stash_wr_data),
    .committed_gen (tbl.committed_gen)
);
