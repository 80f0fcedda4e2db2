// ACL stash entry states

module gr_aclupd_stash
  import gr_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Entry write, landing in the cycle the classifier's stash takes it
    input logic                          wr_en,
    input logic        [ACL_TABLE_W-1:0] wr_table,
    input logic        [ACL_STASH_W-1:0] wr_index,
    input slot_state_e                   wr_state,

    // Entries of one table
    input  logic        [ACL_TABLE_W-1:0] rd_table,
    input  logic        [ACL_STASH_W-1:0] rd_index,
    output slot_state_e                   rd_state,
    output logic                          free_any,
    output logic        [ACL_STASH_W-1:0] free_index
);

  localparam int unsigned STAGES = ACL_WR_LAT - 1;

  slot_state_e [ ACL_TABLES-1:0][ACL_STASH-1:0] state;
  slot_state_e [  ACL_STASH-1:0]                table_states;
  logic                                         array_wr_en;
  logic        [ACL_TABLE_W-1:0]                array_wr_table;
  logic        [ACL_STASH_W-1:0]                array_wr_index;
  slot_state_e                                  array_wr_state;

  // Delay each write by the stash's input stages
  // The engine reads a state only after its own writes have landed, and the
  // copy then matches the classifier's stash in every cycle.
  if (STAGES == 0) begin : g_direct
    assign array_wr_en    = wr_en;
    assign array_wr_table = wr_table;
    assign array_wr_index = wr_index;
    assign array_wr_state = wr_state;
  end else begin : g_stage
    logic        [STAGES-1:0]                  wr_en_q;
    logic        [STAGES-1:0][ACL_TABLE_W-1:0] wr_table_q;
    logic        [STAGES-1:0][ACL_STASH_W-1:0] wr_index_q;
    slot_state_e [STAGES-1:0]                  wr_state_q;

    always_ff @(posedge clk) begin
      if (rst[0]) begin
        wr_en_q <= '0;
      end else begin
        wr_en_q[0] <= wr_en;
        for (int stage = 1; stage < STAGES; stage++) begin
          wr_en_q[stage] <= wr_en_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      wr_table_q[0] <= wr_table;
      wr_index_q[0] <= wr_index;
      wr_state_q[0] <= wr_state;
      for (int stage = 1; stage < STAGES; stage++) begin
        wr_table_q[stage] <= wr_table_q[stage-1];
        wr_index_q[stage] <= wr_index_q[stage-1];
        wr_state_q[stage] <= wr_state_q[stage-1];
      end
    end

    assign array_wr_en    = wr_en_q[STAGES-1];
    assign array_wr_table = wr_table_q[STAGES-1];
    assign array_wr_index = wr_index_q[STAGES-1];
    assign array_wr_state = wr_state_q[STAGES-1];
  end

  // Keep the state of every entry
  // The states of a table take a reset copy of their own, applied last.
  always_ff @(posedge clk) begin
    if (array_wr_en) begin
      state[array_wr_table][array_wr_index] <= array_wr_state;
    end
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      if (rst[(1+table_index)%RESETS]) begin
        for (int entry = 0; entry < ACL_STASH; entry++) begin
          state[table_index][entry] <= SLOT_FREE;
        end
      end
    end
  end

  assign table_states = state[rd_table];
  assign rd_state = table_states[rd_index];

  // Find the lowest free entry
  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int entry = ACL_STASH - 1; entry >= 0; entry--) begin
      if (table_states[entry] == SLOT_FREE) begin
        free_any   = 1'b1;
        free_index = ACL_STASH_W'(entry);
      end
    end
  end

endmodule
