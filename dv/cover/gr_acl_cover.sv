// Route-ACL cover points

module gr_acl_port_cover #(
    parameter int unsigned BEAT_W = 128
) (
    input logic              clk,
    input logic              rst,
    input logic              cpl_tvalid,
    input logic              cpl_tready,
    input logic [BEAT_W-1:0] cpl_tdata
);

  wire       completion_fire = cpl_tvalid && cpl_tready;
  wire [7:0] done_code = cpl_tdata[31:24];

  // Error codes of the rule engine
  code_not_found :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd7);
  code_table_full :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd8);
  code_stage_full :
  cover property (@(posedge clk) disable iff (rst) completion_fire && done_code == 8'd9);

endmodule

module gr_aclupd_cover (
    input logic              clk,
    input logic              rst,
    input logic              path_pick,
    input logic              path_end_free,
    input logic              path_end_stash,
    input logic              stash_free_any,
    input int unsigned       path_moves,
    input logic              norm_start,
    input logic              norm_write,
    input logic              norm_change,
    input logic              commit,
    input logic              discarding
);

  wire path_end = path_pick && (path_end_free || path_end_stash);

  // Displacement paths
  path_several_moves :
  cover property (@(posedge clk) disable iff (rst)
      path_end && (path_end_free || stash_free_any) && path_moves >= 3);
  path_to_stash :
  cover property (@(posedge clk) disable iff (rst)
      path_end && !path_end_free && stash_free_any);
  table_full :
  cover property (@(posedge clk) disable iff (rst)
      path_end && !path_end_free && !stash_free_any);

  // Commit and discard of the staged rules
  discard :
  cover property (@(posedge clk) disable iff (rst) norm_start && discarding);
  normalize_after_commit :
  cover property (@(posedge clk) disable iff (rst) norm_write && norm_change && commit);

endmodule

module gr_acl_lane_cover
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst,
    input logic                                                  committed_gen,
    input logic                                                  in_flight,
    input logic                                                  key_valid,
    input acl_cand_t [ACL_TABLES-1:0][ACL_TABLE_CANDS-1:0] table_cand
);

  logic      gen_q;
  acl_cand_t best;
  logic      from_stash;
  logic      from_way[2];
  logic      tie;

  always_ff @(posedge clk) gen_q <= committed_gen;

  // Find the winner among the candidates of every table, and where it came from
  // Each table hands on its bucket picks first, way 0 then way 1, then its
  // stash picks.
  always_comb begin
    int unsigned best_table;
    best = '0;
    best_table = 0;
    from_stash = 1'b0;
    from_way[0] = 1'b0;
    from_way[1] = 1'b0;
    tie = 1'b0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int cand = 0; cand < ACL_TABLE_CANDS; cand++) begin
        best = acl_pick(best, table_cand[table_index][cand]);
      end
    end
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int cand = 0; cand < ACL_TABLE_CANDS; cand++) begin
        if (best.valid && table_cand[table_index][cand] == best) begin
          best_table = table_index;
          if (cand >= ACL_SLOTS) from_stash = 1'b1;
          else from_way[2*cand/ACL_SLOTS] = 1'b1;
        end
      end
    end
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int cand = 0; cand < ACL_TABLE_CANDS; cand++) begin
        if (best.valid && table_index != best_table && table_cand[table_index][cand].valid &&
            table_cand[table_index][cand].rank == best.rank &&
            table_cand[table_index][cand].id != best.id) begin
          tie = 1'b1;
        end
      end
    end
  end

  // Generation change while a key is in the classifier
  commit_with_lookups :
  cover property (@(posedge clk) disable iff (rst) committed_gen != gen_q && in_flight);

  // Origin of the winning rule
  hit_from_stash :
  cover property (@(posedge clk) disable iff (rst) key_valid && from_stash);
  hit_from_way0 :
  cover property (@(posedge clk) disable iff (rst) key_valid && from_way[0]);
  hit_from_way1 :
  cover property (@(posedge clk) disable iff (rst) key_valid && from_way[1]);
  rank_tie_by_id :
  cover property (@(posedge clk) disable iff (rst) key_valid && tie);

endmodule

bind gr_fib gr_acl_port_cover u_acl_port_cover (.*);

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_aclupd gr_aclupd_cover u_aclupd_cover (
    .clk           (clk),
    .rst           (&rst),
    .path_pick     (state == S_PATH_PICK),
    .path_end_free (path_end_free),
    .path_end_stash(path_end_stash),
    .stash_free_any(stash_free_any),
    .path_moves    (32'(path_length)),
    .norm_start    (state == S_NORM_START),
    .norm_write    (state == S_NORM_WRITE),
    .norm_change   (norm_change),
    .commit        (cmd_q.opcode == OP_ACL_COMMIT),
    .discarding    (cmd_q.opcode == OP_ACL_DISCARD)
);

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_acl_lane gr_acl_lane_cover u_lane_cover (
    .clk          (clk),
    .rst          (&rst),
    .committed_gen(committed_gen),
    .in_flight    (valid_q != '0),
    .key_valid    (valid_q[ACL_TREE_CYCLES]),
    .table_cand   (table_cand)
);
