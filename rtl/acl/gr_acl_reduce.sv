// ACL candidate pick levels

module gr_acl_reduce
  import gr_pkg::*;
  import gr_acl_pkg::*;
#(
    parameter int unsigned COUNT  = 8,
    parameter int unsigned ROUNDS = 1,
    parameter int unsigned KEEP   = (COUNT + (1 << ROUNDS) - 1) >> ROUNDS
) (
    input  acl_cand_t [COUNT-1:0] in,
    output acl_cand_t [ KEEP-1:0] out
);

  // Pick pairwise, passing an odd last candidate through
  for (genvar level = 0; level <= ROUNDS; level++) begin : g_level
    localparam int unsigned WIDTH = (COUNT + (1 << level) - 1) >> level;

    acl_cand_t [WIDTH-1:0] cand;

    if (level == 0) begin : g_in
      assign cand = in;
    end else begin : g_pick
      localparam int unsigned PREV = (COUNT + (1 << (level - 1)) - 1) >> (level - 1);

      for (genvar index = 0; index < WIDTH; index++) begin : g_pair
        if (2 * index + 1 < PREV) begin : g_two
          assign cand[index] = acl_pick(
              g_level[level-1].cand[2*index], g_level[level-1].cand[2*index+1]
          );
        end else begin : g_one
          assign cand[index] = g_level[level-1].cand[2*index];
        end
      end
    end
  end

  assign out = g_level[ROUNDS].cand;

endmodule
