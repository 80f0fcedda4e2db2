// Read copy checker

module gr_ram_read_chk #(
    parameter int unsigned COPIES = 1,
    parameter int unsigned AW = 1
) (
    input logic                      clk,
    input logic                      rst,
    input logic [COPIES-1:0]         re,
    input logic [COPIES-1:0][AW-1:0] raddr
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

  // Compare every copy with the first
  logic copies_equal;

  always_comb begin
    copies_equal = 1'b1;
    for (int copy = 1; copy < COPIES; copy++) begin
      if ((re[copy] != re[0]) || (raddr[copy] != raddr[0])) begin
        copies_equal = 1'b0;
      end
    end
  end

  // Keep the copies of a read alike
  // Each copy serves only its own cluster, so a copy that differs would
  // read another word, or none, from that cluster's groups.
  a_copies_equal :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (|re) |-> copies_equal);

endmodule

bind gr_ram_1r1w gr_ram_read_chk #(
    .COPIES(READ_COPIES),
    .AW    (AW)
) u_read_chk (
    .clk  (clk),
    .rst  (rst),
    .re   (re),
    .raddr(raddr)
);

bind gr_ram_1r1w_pack gr_ram_read_chk #(
    .COPIES(READ_COPIES),
    .AW    (AW)
) u_read_chk (
    .clk  (clk),
    .rst  (rst),
    .re   (re),
    .raddr(raddr)
);
