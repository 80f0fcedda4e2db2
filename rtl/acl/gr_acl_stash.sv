// ACL stash flops

module gr_acl_stash
  import gr_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Entry write, landing ACL_WR_LAT cycles after it is presented
    input logic                        wr_en,
    input logic      [ACL_TABLE_W-1:0] wr_table,
    input logic      [ACL_STASH_W-1:0] wr_index,
    input acl_slot_t                   wr_data,

    // Entry read, returned ACL_CTL_RD_LAT cycles after it is presented
    input  logic                        rd_en,
    input  logic      [ACL_TABLE_W-1:0] rd_table,
    input  logic      [ACL_STASH_W-1:0] rd_index,
    output acl_slot_t                   rd_data,

    // Every entry, to the compares of both lanes
    output acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] entries
);

  localparam int unsigned STAGES = ACL_WR_LAT - 1;

  logic                        array_wr_en;
  logic      [ACL_TABLE_W-1:0] array_wr_table;
  logic      [ACL_STASH_W-1:0] array_wr_index;
  acl_slot_t                   array_wr_data;
  logic                        array_rd_en;
  logic      [ACL_TABLE_W-1:0] array_rd_table;
  logic      [ACL_STASH_W-1:0] array_rd_index;

  if (ACL_CTL_RD_LAT != ACL_WR_LAT) begin : g_bad_latency
    $error("The stash read port answers in the write latency");
  end

  // Delay writes and reads as the bucket tables' input stages do
  // A read then sees exactly the writes presented before it, as the
  // control copy's reads do.
  if (STAGES == 0) begin : g_direct
    assign array_wr_en    = wr_en;
    assign array_wr_table = wr_table;
    assign array_wr_index = wr_index;
    assign array_wr_data  = wr_data;
    assign array_rd_en    = rd_en;
    assign array_rd_table = rd_table;
    assign array_rd_index = rd_index;
  end else begin : g_stage
    logic      [STAGES-1:0]                  wr_en_q;
    logic      [STAGES-1:0][ACL_TABLE_W-1:0] wr_table_q;
    logic      [STAGES-1:0][ACL_STASH_W-1:0] wr_index_q;
    acl_slot_t [STAGES-1:0]                  wr_data_q;
    logic      [STAGES-1:0]                  rd_en_q;
    logic      [STAGES-1:0][ACL_TABLE_W-1:0] rd_table_q;
    logic      [STAGES-1:0][ACL_STASH_W-1:0] rd_index_q;

    always_ff @(posedge clk) begin
      if (rst[0]) begin
        wr_en_q <= '0;
        rd_en_q <= '0;
      end else begin
        wr_en_q[0] <= wr_en;
        rd_en_q[0] <= rd_en;
        for (int stage = 1; stage < STAGES; stage++) begin
          wr_en_q[stage] <= wr_en_q[stage-1];
          rd_en_q[stage] <= rd_en_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      wr_table_q[0] <= wr_table;
      wr_index_q[0] <= wr_index;
      wr_data_q[0]  <= wr_data;
      rd_table_q[0] <= rd_table;
      rd_index_q[0] <= rd_index;
      for (int stage = 1; stage < STAGES; stage++) begin
        wr_table_q[stage] <= wr_table_q[stage-1];
        wr_index_q[stage] <= wr_index_q[stage-1];
        wr_data_q[stage]  <= wr_data_q[stage-1];
        rd_table_q[stage] <= rd_table_q[stage-1];
        rd_index_q[stage] <= rd_index_q[stage-1];
      end
    end

    assign array_wr_en    = wr_en_q[STAGES-1];
    assign array_wr_table = wr_table_q[STAGES-1];
    assign array_wr_index = wr_index_q[STAGES-1];
    assign array_wr_data  = wr_data_q[STAGES-1];
    assign array_rd_en    = rd_en_q[STAGES-1];
    assign array_rd_table = rd_table_q[STAGES-1];
    assign array_rd_index = rd_index_q[STAGES-1];
  end

  // Keep one set of entries per table
  // Only the state of each entry is reset, the rule is ignored while free.
  // The states of a table take a reset copy of their own.
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    for (genvar entry = 0; entry < ACL_STASH; entry++) begin : g_entry
      logic hit;

      assign hit = array_wr_en && array_wr_table == ACL_TABLE_W'(table_index) &&
          array_wr_index == ACL_STASH_W'(entry);

      always_ff @(posedge clk) begin
        if (rst[(1+table_index)%RESETS]) begin
          entries[table_index][entry].state <= SLOT_FREE;
        end else if (hit) begin
          entries[table_index][entry].state <= array_wr_data.state;
        end
      end

      always_ff @(posedge clk) begin
        if (hit) begin
          entries[table_index][entry].gen  <= array_wr_data.gen;
          entries[table_index][entry].rule <= array_wr_data.rule;
        end
      end
    end
  end

  // Register the entry read, before this cycle's write lands
  always_ff @(posedge clk) begin
    if (array_rd_en) begin
      rd_data <= entries[array_rd_table][array_rd_index];
    end
  end

endmodule
