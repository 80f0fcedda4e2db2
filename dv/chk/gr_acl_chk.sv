// ACL classifier checker

module gr_acl_chk
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst,
    input logic        [LANES-1:0]                      key_valid,
    input key_t        [LANES-1:0]                      key,
    input logic                                         committed_gen,
    input acl_bucket_t [LANES-1:0][ACL_TABLES-1:0][1:0] bucket_data,
    input logic        [LANES-1:0]                      win_valid,
    input acl_res_t    [LANES-1:0]                      res,
    input logic        [LANES-1:0]                      inc_valid,
    input logic        [LANES-1:0][ RULE_ID_W-1:0]      inc_id,
    input logic        [LANES-1:0][          15:0]      inc_bytes,
    // Bucket read copies of every table and way
    input logic        [LANES-1:0][ACL_READ_COPIES-1:0] read_valid,
    input logic        [LANES-1:0][ACL_TABLES-1:0][ACL_READ_COPIES-1:0][1:0][ACL_BUCKET_AW-1:0] read_bucket
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int unsigned SAMPLE = ACL_SAMPLE_CYCLES;
  localparam int unsigned DATA = ACL_DATA_CYCLES;
  localparam int unsigned SKEW = DATA - SAMPLE;
  localparam int unsigned WIN = ACL_WIN_CYCLES;
  localparam int unsigned LAST = ACL_RES_CYCLES;

  // Best visible rule that matches a key, searched slot by slot
  typedef struct packed {
    logic                   hit;
    logic [RULE_PRIO_W-1:0] rank;
    acl_res_t               res;
  } best_t;

  // Rules carry their result fields and keys their reserved bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rule_matches(input acl_rule_t rule, input key_t probe);
    logic [ADDR_W-1:0] src_mask;
    logic [ADDR_W-1:0] dst_mask;
    src_mask = prefix_mask(rule.family, rule.src_len);
    dst_mask = prefix_mask(rule.family, rule.dst_len);
    return (rule.vrf == probe.vrf) && (rule.family == probe.family) &&
        ((probe.src & src_mask) == (rule.src & src_mask)) &&
        ((probe.dst & dst_mask) == (rule.dst & dst_mask)) &&
        (probe.src_port >= rule.sport_lo) && (probe.src_port <= rule.sport_hi) &&
        (probe.dst_port >= rule.dport_lo) && (probe.dst_port <= rule.dport_hi) &&
        (rule.protocol_any || (rule.protocol == probe.protocol)) &&
        (rule.dscp_any || (rule.dscp == probe.dscp)) && (rule.prio_any || (rule.prio == probe.prio));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic best_t offer(input best_t best, input acl_slot_t slot, input logic gen,
                                  input key_t probe);
    best_t next;
    next = best;
    if (acl_slot_visible(slot, gen) && rule_matches(slot.rule, probe)) begin
      if (!best.hit || (slot.rule.rank > best.rank) ||
          ((slot.rule.rank == best.rank) && (slot.rule.id < best.res.rule_id))) begin
        next.hit         = 1'b1;
        next.rank        = slot.rule.rank;
        next.res.hit     = 1'b1;
        next.res.action  = slot.rule.action;
        next.res.target  = slot.rule.target;
        next.res.tclass  = slot.rule.tclass;
        next.res.rule_id = slot.rule.id;
      end
    end
    return next;
  endfunction

  // Gather the stash entries of every table
  // A bind cannot loop over the tables, so each entry is reached through the
  // classifier instance that holds this checker.
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash;

  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_stash
    assign stash[table_index] = gr_acl.u_stash_bank.g_table[table_index].u_stash.entries;
  end

  logic [LANES-1:0][LAST:1] valid_q;
  key_t [LANES-1:0][DATA:1] key_q;
  logic [LANES-1:0][WIN:1][15:0] bytes_q;
  logic [SKEW:1] gen_q;

  // Track the lookups and their keys
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      valid_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        valid_q[lane] <= {valid_q[lane][LAST-1:1], key_valid[lane]};
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      key_q[lane]   <= {key_q[lane][DATA-1:1], key[lane]};
      bytes_q[lane] <= {bytes_q[lane][WIN-1:1], key[lane].pkt_len};
    end
    gen_q[1] <= committed_gen;
    for (int stage = 2; stage <= SKEW; stage++) begin
      gen_q[stage] <= gen_q[stage-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic  copies_equal;
    best_t stash_best;
    best_t [SKEW:1] stash_best_q;
    best_t best;
    acl_res_t [LAST:DATA+1] expect_q;

    // Search the stash in the snapshot cycle
    always_comb begin
      stash_best = '0;
      for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int entry = 0; entry < ACL_STASH; entry++) begin
          stash_best =
              offer(stash_best, stash[table_index][entry], committed_gen, key_q[lane][SAMPLE]);
        end
      end
    end

    // Add the bucket slots that the lane read, under the snapshot's generation
    always_comb begin
      best = stash_best_q[SKEW];
      for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
        for (int way = 0; way < 2; way++) begin
          for (int slot = 0; slot < ACL_SLOTS; slot++) begin
            best =
                offer(best, bucket_data[lane][table_index][way][slot], gen_q[SKEW],
                      key_q[lane][DATA]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      stash_best_q[1] <= stash_best;
      for (int stage = 2; stage <= SKEW; stage++) begin
        stash_best_q[stage] <= stash_best_q[stage-1];
      end
      expect_q     <= {expect_q[LAST-1:DATA+1], best.res};
    end

    // Compare the read copies, buckets only where a read is made
    always_comb begin
      copies_equal = 1'b1;
      for (int copy = 1; copy < ACL_READ_COPIES; copy++) begin
        copies_equal &= (read_valid[lane][copy] == read_valid[lane][0]);
        for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
          copies_equal &= !read_valid[lane][0] ||
              (read_bucket[lane][table_index][copy] == read_bucket[lane][table_index][0]);
        end
      end
    end

    // Every bucket read copy carries the first copy's request
    a_read_copies :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) copies_equal);

    // A lookup without a visible matching rule never hits
    a_miss :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        valid_q[lane][LAST] && !expect_q[LAST].hit |-> !res[lane].hit);

    // A hit returns the best rule exactly at the resolve stage
    a_hit :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        valid_q[lane][LAST] && expect_q[LAST].hit |-> res[lane] == expect_q[LAST]);

    // The winner stage carries exactly the admitted lookups
    a_win_valid :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) win_valid[lane] == valid_q[lane][WIN]);

    // Count every hit once, with the winner and the packet length
    a_count :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        inc_valid[lane] == (valid_q[lane][WIN] && expect_q[WIN].hit));

    a_count_rule :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        inc_valid[lane] |-> inc_id[lane] == expect_q[WIN].rule_id &&
        inc_bytes[lane] == bytes_q[lane][WIN]);
  end

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_acl gr_acl_chk u_acl_chk (
    .clk          (clk),
    .rst          (&rst),
    .key_valid    (key.valid),
    .key          (key.key),
    .committed_gen(tbl.committed_gen),
    .bucket_data  ({g_lane[1].u_lane.bucket_data, g_lane[0].u_lane.bucket_data}),
    .win_valid    (win_valid),
    .res          (res.res),
    .inc_valid    (cnt.inc_valid),
    .inc_id       (cnt.inc_id),
    .inc_bytes    (cnt.inc_bytes),
    .read_valid   ({g_lane[1].u_lane.read_valid, g_lane[0].u_lane.read_valid}),
    .read_bucket  ({g_lane[1].u_lane.bucket, g_lane[0].u_lane.bucket})
);
