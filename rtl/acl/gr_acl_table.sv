// ACL compare and first picks of one table

module gr_acl_table
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input logic clk,

    // Stash and generation in the snapshot cycle
    input logic                           committed_gen,
    input acl_slot_t      [ACL_STASH-1:0] stash,
    input acl_match_key_t                 stash_key,

    // Bucket data, when it returns
    input acl_bucket_t    [1:0] bucket_data,
    input acl_match_key_t       bucket_key,

    output acl_cand_t [ACL_TABLE_CANDS-1:0] cand
);

  localparam int unsigned WAY_SLOTS = 2 * ACL_SLOTS;
  localparam int unsigned STASH_HALF = (ACL_STASH + 1) / 2;
  localparam int unsigned SKEW = ACL_DATA_CYCLES - ACL_SAMPLE_CYCLES;

  logic       [          SKEW-1:0]                     gen_q;
  acl_check_t [     ACL_STASH-1:0]                     stash_check;
  acl_cand_t  [     ACL_STASH-1:0]                     stash_cand;
  acl_cand_t  [    STASH_HALF-1:0]                     stash_half;
  acl_cand_t  [    STASH_HALF-1:0]                     stash_half_q;
  acl_cand_t  [ACL_STASH_KEEP-1:0]                     stash_keep;
  acl_cand_t  [          SKEW-1:0][ACL_STASH_KEEP-1:0] stash_keep_q;
  acl_check_t [     WAY_SLOTS-1:0]                     slot_check;
  acl_cand_t  [     WAY_SLOTS-1:0]                     slot_cand;
  acl_cand_t  [     ACL_SLOTS-1:0]                     slot_keep;
  acl_cand_t  [     ACL_SLOTS-1:0]                     slot_keep_q;

  // Compare the stash in the snapshot cycle, keeping only the outcome
  // The generation of that cycle is held until the bucket data returns.
  always_ff @(posedge clk) begin
    gen_q[0] <= committed_gen;
    for (int stage = 1; stage < SKEW; stage++) begin
      gen_q[stage] <= gen_q[stage-1];
    end
    for (int entry = 0; entry < ACL_STASH; entry++) begin
      stash_check[entry] <= acl_compare(stash[entry], committed_gen, stash_key);
    end
  end

  // Finish the stash compare and pick one level
  always_comb begin
    for (int entry = 0; entry < ACL_STASH; entry++) begin
      stash_cand[entry] = acl_resolve(stash_check[entry]);
    end
  end

  gr_acl_reduce #(
      .COUNT (ACL_STASH),
      .ROUNDS(1)
  ) u_stash_first (
      .in (stash_cand),
      .out(stash_half)
  );

  // Compare the bucket slots of both ways
  always_ff @(posedge clk) begin
    stash_half_q <= stash_half;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < ACL_SLOTS; slot++) begin
        slot_check[way*ACL_SLOTS+slot] <=
            acl_compare(bucket_data[way][slot], gen_q[SKEW-1], bucket_key);
      end
    end
  end

  // Finish the slot compare and pick one level
  always_comb begin
    for (int slot = 0; slot < WAY_SLOTS; slot++) begin
      slot_cand[slot] = acl_resolve(slot_check[slot]);
    end
  end

  gr_acl_reduce #(
      .COUNT (WAY_SLOTS),
      .ROUNDS(1)
  ) u_slot_first (
      .in (slot_cand),
      .out(slot_keep)
  );

  // Pick two more stash levels meanwhile
  gr_acl_reduce #(
      .COUNT (STASH_HALF),
      .ROUNDS(2)
  ) u_stash_next (
      .in (stash_half_q),
      .out(stash_keep)
  );

  // Hold the stash picks until the slot picks catch up
  always_ff @(posedge clk) begin
    slot_keep_q     <= slot_keep;
    stash_keep_q[0] <= stash_keep;
    for (int stage = 1; stage < SKEW; stage++) begin
      stash_keep_q[stage] <= stash_keep_q[stage-1];
    end
  end

  assign cand = {stash_keep_q[SKEW-1], slot_keep_q};

endmodule
