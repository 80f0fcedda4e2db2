// ACL bucket compare and first pick of one table

module gr_acl_table
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input logic clk,

    // Generation in the snapshot cycle
    input logic committed_gen,

    // Bucket data, when it returns
    input acl_bucket_t    [1:0] bucket_data,
    input acl_match_key_t       bucket_key,

    output acl_cand_t [ACL_SLOTS-1:0] cand
);

  localparam int unsigned WAY_SLOTS = 2 * ACL_SLOTS;
  localparam int unsigned SKEW = ACL_DATA_CYCLES - ACL_SAMPLE_CYCLES;

  logic       [     SKEW-1:0] gen_q;
  acl_check_t [WAY_SLOTS-1:0] slot_check;
  acl_cand_t  [WAY_SLOTS-1:0] slot_cand;
  acl_cand_t  [ACL_SLOTS-1:0] slot_keep;
  acl_cand_t  [ACL_SLOTS-1:0] slot_keep_q;

  // Hold the snapshot's generation until the bucket data returns
  always_ff @(posedge clk) begin
    gen_q[0] <= committed_gen;
    for (int stage = 1; stage < SKEW; stage++) begin
      gen_q[stage] <= gen_q[stage-1];
    end
  end

  // Compare the bucket slots of both ways
  always_ff @(posedge clk) begin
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

  always_ff @(posedge clk) begin
    slot_keep_q <= slot_keep;
  end

  assign cand = slot_keep_q;

endmodule
