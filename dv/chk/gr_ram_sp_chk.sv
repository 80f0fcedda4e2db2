// Single-port tile group checker

module gr_ram_sp_chk (
    input logic clk,
    input logic rst,
    input logic read_in,
    input logic write_in,
    input logic read_port,
    input logic write_port
);

  // Keep reads and writes apart at the group and at its tiles
  // A read and a write in one cycle would find the tiles of a single-port
  // group busy, and one of the two requests would be lost.
  a_request_one :
  assert property (@(posedge clk) disable iff (rst) !(read_in && write_in));

  a_port_one :
  assert property (@(posedge clk) disable iff (rst) !(read_port && write_port));

endmodule

bind gr_ram_sp_group gr_ram_sp_chk u_sp_chk (
    .clk       (clk),
    .rst       (rst),
    .read_in   (read_hit),
    .write_in  (write_hit),
    .read_port (read_hit_q),
    .write_port(write_hit_q)
);
