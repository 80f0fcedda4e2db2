// Pool checker

module gr_pool_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic node_write,
    input logic run_write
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

  // Initialization stays done until the next reset
  a_init_done_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) init_done |=> init_done);

  a_init_reset :
  assert property (@(posedge clk) rst |=> !init_done);

  // The builder writes only after initialization
  a_node_write_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_write |-> init_done);

  a_run_write_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_write |-> init_done);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_pool gr_pool_chk u_chk (
    .clk       (clk),
    .rst       (&rst),
    .init_done (init_done),
    .node_write(ctl.node_en && ctl.node_we),
    .run_write (ctl.run_en && ctl.run_we)
);
