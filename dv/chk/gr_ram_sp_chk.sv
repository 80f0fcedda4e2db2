// Single-port tile group checker

module gr_ram_sp_chk (
    input logic clk,
    input logic rst,
    input logic read_in,
    input logic write_in,
    input logic read_port,
    input logic write_port
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Keep reads and writes apart at the group and at its tiles
  // A read and a write in one cycle would find the tiles of a single-port
  // group busy, and one of the two requests would be lost.
  a_request_one :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(read_in && write_in));

  a_port_one :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(read_port && write_port));

endmodule

bind gr_ram_sp_group gr_ram_sp_chk u_sp_chk (
    .clk       (clk),
    .rst       (rst),
    .read_in   (read_hit),
    .write_in  (write_hit),
    .read_port (read_hit_q),
    .write_port(write_hit_q)
);
