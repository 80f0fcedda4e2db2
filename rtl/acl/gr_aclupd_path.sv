// ACL displacement path registers

module gr_aclupd_path
  import gr_pkg::*;
#(
    parameter int unsigned LENGTH_W = $clog2(ACL_MAX_MOVES + 1),
    parameter int unsigned INDEX_W  = $clog2(ACL_MAX_MOVES)
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                clear,
    output logic [LENGTH_W-1:0] length,

    // Append one slot
    input logic                     push,
    input logic                     push_way,
    input logic [ACL_BUCKET_AW-1:0] push_bucket,
    input logic [   ACL_SLOT_W-1:0] push_slot,

    // Slots of one bucket that the path holds, one cycle after the probe
    input  logic                     probe,
    input  logic                     probe_way,
    input  logic [ACL_BUCKET_AW-1:0] probe_bucket,
    output logic [    ACL_SLOTS-1:0] on_path,

    input  logic [      INDEX_W-1:0] rd_index,
    output logic                     rd_way,
    output logic [ACL_BUCKET_AW-1:0] rd_bucket,
    output logic [   ACL_SLOT_W-1:0] rd_slot
);

  localparam int unsigned ENTRY_W = 1 + ACL_BUCKET_AW + ACL_SLOT_W;

  logic [ACL_MAX_MOVES-1:0][ENTRY_W-1:0] entry;
  logic [ACL_MAX_MOVES-1:0]              used;
  logic [    ACL_SLOTS-1:0]              hit;

  assign {rd_way, rd_bucket, rd_slot} = entry[rd_index];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      length <= '0;
      used   <= '0;
    end else if (push && length != LENGTH_W'(ACL_MAX_MOVES)) begin
      length <= length + 1'b1;
      used[length[INDEX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push && length != LENGTH_W'(ACL_MAX_MOVES)) begin
      entry[length[INDEX_W-1:0]] <= {push_way, push_bucket, push_slot};
    end
  end

  // Compare the probed bucket with every entry
  always_comb begin
    hit = '0;
    for (int slot = 0; slot < ACL_SLOTS; slot++) begin
      for (int index = 0; index < ACL_MAX_MOVES; index++) begin
        if (used[index] && entry[index] == {probe_way, probe_bucket, ACL_SLOT_W'(slot)}) begin
          hit[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      on_path <= '0;
    end else if (probe) begin
      on_path <= hit;
    end
  end

endmodule
