// ACL stash flops

module gr_aclupd_stash
  import gr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    output acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash,

    input logic                        wr_en,
    input logic      [ACL_TABLE_W-1:0] wr_table,
    input logic      [ACL_STASH_W-1:0] wr_index,
    input acl_slot_t                   wr_data,

    // Entries of one table
    input  logic      [ACL_TABLE_W-1:0] rd_table,
    input  logic      [ACL_STASH_W-1:0] rd_index,
    output acl_slot_t                   rd_data,
    output logic                        free_any,
    output logic      [ACL_STASH_W-1:0] free_index
);

  acl_slot_t [ACL_STASH-1:0] table_entries;

  // Reset only the state of each entry, the rule is ignored while free
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    for (genvar entry = 0; entry < ACL_STASH; entry++) begin : g_entry
      logic hit;

      assign hit = wr_en && wr_table == ACL_TABLE_W'(table_index) &&
          wr_index == ACL_STASH_W'(entry);

      always_ff @(posedge clk) begin
        if (rst) begin
          stash[table_index][entry].state <= SLOT_FREE;
        end else if (hit) begin
          stash[table_index][entry].state <= wr_data.state;
        end
      end

      always_ff @(posedge clk) begin
        if (hit) begin
          stash[table_index][entry].gen  <= wr_data.gen;
          stash[table_index][entry].rule <= wr_data.rule;
        end
      end
    end
  end

  assign table_entries = stash[rd_table];
  assign rd_data = table_entries[rd_index];

  // Find the lowest free entry
  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int entry = ACL_STASH - 1; entry >= 0; entry--) begin
      if (table_entries[entry].state == SLOT_FREE) begin
        free_any   = 1'b1;
        free_index = ACL_STASH_W'(entry);
      end
    end
  end

endmodule
