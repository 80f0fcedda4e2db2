// ACL stashes of all tables

module gr_acl_stash_bank
  import gr_pkg::*;
  import gr_acl_pkg::*;
#(
    parameter int unsigned RESETS = ACL_STASH_RESETS
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Entry write from the rule engine to table wr_table
    input logic                        wr_en,
    input logic      [ACL_TABLE_W-1:0] wr_table,
    input logic      [ACL_STASH_W-1:0] wr_index,
    input acl_slot_t                   wr_data,

    // Entry read, held from ACL_CTL_RD_LAT cycles later
    input  logic                        rd_en,
    input  logic      [ACL_TABLE_W-1:0] rd_table,
    input  logic      [ACL_STASH_W-1:0] rd_index,
    output acl_slot_t                   rd_data,

    // Keys of both lanes and the generation, in the snapshot cycle
    input logic                       committed_gen,
    input acl_match_key_t [LANES-1:0] key,

    // Stash candidates of each table and lane
    output acl_cand_t [ACL_TABLES-1:0][LANES-1:0][ACL_STASH_KEEP-1:0] cand
);

  acl_slot_t [ACL_TABLES-1:0] table_rd_data;

  // Keep each table's stash beside the compares of both lanes
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    gr_acl_stash u_stash (
        .clk          (clk),
        .rst          (rst[table_index%RESETS]),
        .table_id     (ACL_TABLE_W'(table_index)),
        .wr_en        (wr_en),
        .wr_table     (wr_table),
        .wr_index     (wr_index),
        .wr_data      (wr_data),
        .rd_en        (rd_en),
        .rd_table     (rd_table),
        .rd_index     (rd_index),
        .rd_data      (table_rd_data[table_index]),
        .committed_gen(committed_gen),
        .key          (key),
        .cand         (cand[table_index])
    );
  end

  // Merge the reads, of which only the table read last is nonzero
  always_comb begin
    rd_data = '0;
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      rd_data |= table_rd_data[table_index];
    end
  end

endmodule
