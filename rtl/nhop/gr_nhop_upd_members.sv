// ECMP member table

module gr_nhop_upd_members
  import gr_pkg::*;
(
    input  logic                clk,
    input  logic                rst,
    input  logic                clear,
    input  logic [    NH_W-1:0] probe_nh,
    output logic                probe_hit,
    output logic [BUCKET_W-1:0] probe_index,
    input  logic                insert,
    output logic [  BUCKET_W:0] size,
    input  logic                drop,
    input  logic [BUCKET_W-1:0] drop_index,
    input  logic [  BUCKET_W:0] quota,
    input  logic                take_valid,
    input  logic                take_above,
    input  logic [BUCKET_W-1:0] take_member,
    output logic                take_ok,
    input  logic                give_valid,
    output logic [    NH_W-1:0] give_nh
);

  localparam int unsigned COUNT_W = BUCKET_W + 1;

  typedef logic [BUCKETS-1:0] member_mask_t;

  logic         [BUCKETS-1:0][   NH_W-1:0] member_nh;
  logic         [BUCKETS-1:0][COUNT_W-1:0] member_count;
  member_mask_t                            member_valid;
  member_mask_t                            probe_match;
  member_mask_t                            insert_slot;
  member_mask_t                            below_quota;
  member_mask_t                            at_quota;
  member_mask_t                            give_pick;
  member_mask_t                            take_slot;
  logic         [COUNT_W-1:0]              quota_next;
  logic         [COUNT_W-1:0]              take_count;

  // Keep only the lowest set bit, with a log-depth prefix OR
  function automatic member_mask_t first_set(input member_mask_t mask);
    member_mask_t below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < BUCKETS; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  // Encode a one-hot mask with one OR tree per index bit
  function automatic logic [BUCKET_W-1:0] encode(input member_mask_t onehot);
    logic [BUCKET_W-1:0] index;
    for (int unsigned bit_pos = 0; bit_pos < BUCKET_W; bit_pos++) begin
      member_mask_t select;
      for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
        select[slot] = onehot[slot] && slot[bit_pos];
      end
      index[bit_pos] = |select;
    end
    return index;
  endfunction

  // Compare the probe with every member
  always_comb begin
    for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
      probe_match[slot] = member_valid[slot] && (member_nh[slot] == probe_nh);
      insert_slot[slot] = (size == COUNT_W'(slot));
    end
    probe_hit   = |probe_match;
    probe_index = probe_hit ? encode(probe_match) : size[BUCKET_W-1:0];
  end

  // Pick the member that gives up a bucket
  assign quota_next = quota + 1'b1;
  assign take_count = member_count[take_member];
  assign take_ok = take_above ? (take_count > quota_next) : (take_count == quota_next);

  always_comb begin
    for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
      take_slot[slot] = take_valid && (take_member == BUCKET_W'(slot));
    end
  end

  // Pick the member that receives a bucket
  always_comb begin
    for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
      below_quota[slot] = member_valid[slot] && (member_count[slot] < quota);
      at_quota[slot]    = member_valid[slot] && (member_count[slot] == quota);
    end
    give_pick = (|below_quota) ? first_set(below_quota) : first_set(at_quota);
  end

  always_comb begin
    give_nh = '0;
    for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
      give_nh = give_nh | (give_pick[slot] ? member_nh[slot] : '0);
    end
  end

  // Track valid members and the table size
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      member_valid <= '0;
      size <= '0;
    end else begin
      if (insert && !probe_hit) begin
        member_valid <= member_valid | insert_slot;
        size <= size + 1'b1;
      end
      if (drop) begin
        member_valid[drop_index] <= 1'b0;
      end
    end
  end

  // Update next hops and bucket counts
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < BUCKETS; slot++) begin
      if (insert && !probe_hit && insert_slot[slot]) begin
        member_nh[slot] <= probe_nh;
        member_count[slot] <= COUNT_W'(1'b1);
      end else if (insert && probe_match[slot]) begin
        member_count[slot] <= member_count[slot] + 1'b1;
      end else if (take_slot[slot] && take_ok) begin
        member_count[slot] <= member_count[slot] - 1'b1;
      end else if (give_valid && give_pick[slot]) begin
        member_count[slot] <= member_count[slot] + 1'b1;
      end
    end
  end

endmodule
