// ACL staged-change list

module gr_aclupd_stage
  import gr_pkg::*;
#(
    parameter int unsigned LOC_W   = 16,
    parameter int unsigned COUNT_W = $clog2(ACL_STAGE_DEPTH + 1),
    parameter int unsigned INDEX_W = $clog2(ACL_STAGE_DEPTH),
    parameter int unsigned RESETS  = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    output logic [COUNT_W-1:0] count,
    output logic               full,

    // Append one change, or a change that left no staged slot
    input logic             add,
    input logic             add_void,
    input logic [LOC_W-1:0] add_location,

    // Follow a slot that a move relocates
    input logic             relocate,
    input logic [LOC_W-1:0] relocate_from,
    input logic [LOC_W-1:0] relocate_to,

    input  logic               clear,
    input  logic [INDEX_W-1:0] rd_index,
    output logic               rd_void,
    output logic [  LOC_W-1:0] rd_location
);

  logic [ACL_STAGE_DEPTH-1:0]            entry_void;
  logic [ACL_STAGE_DEPTH-1:0][LOC_W-1:0] entry_location;

  assign full = (count == COUNT_W'(ACL_STAGE_DEPTH));
  assign rd_void = entry_void[rd_index];
  assign rd_location = entry_location[rd_index];

  always_ff @(posedge clk) begin
    if (rst[0] || clear) begin
      count <= '0;
    end else if (add && !full) begin
      count <= count + 1'b1;
    end
  end

  // Update every matching entry at once
  // A slot freed by the delete of a staged insert can be taken again, so two
  // entries may name one slot. Normalizing it twice is harmless.
  for (genvar entry = 0; entry < ACL_STAGE_DEPTH; entry++) begin : g_entry
    logic appended;
    logic moved;

    assign appended = add && !full && count == COUNT_W'(entry);
    assign moved = relocate && !entry_void[entry] && entry_location[entry] == relocate_from &&
        COUNT_W'(entry) < count;

    always_ff @(posedge clk) begin
      if (rst[(1+entry)%RESETS]) begin
        entry_void[entry] <= 1'b1;
        entry_location[entry] <= '0;
      end else if (appended) begin
        entry_void[entry] <= add_void;
        entry_location[entry] <= add_location;
      end else if (moved) begin
        entry_location[entry] <= relocate_to;
      end
    end
  end

endmodule
