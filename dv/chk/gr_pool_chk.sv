// Pool checker

module gr_pool_chk
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 0
) (
    input logic                                                   clk,
    input logic                                                   rst,
    input logic                                                   init_done,
    input logic                                                   node_write,
    input logic                                                   run_write,
    input logic [LANES-1:0][NODE_READ_COPIES-1:0]                 node_en,
    input logic [LANES-1:0][NODE_READ_COPIES-1:0][NODE_AW-1:0]    node_addr,
    input logic [LANES-1:0][ RUN_READ_COPIES-1:0]                 run_en,
    input logic [LANES-1:0][ RUN_READ_COPIES-1:0][ RUN_AW-1:0]    run_addr
);

  localparam int unsigned NODE_COPIES = node_read_copies(LEVEL);
  localparam int unsigned RUN_COPIES = run_read_copies(LEVEL);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Compare the read copies that the pool uses with the first
  logic [LANES-1:0] node_copies_equal;
  logic [LANES-1:0] run_copies_equal;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      node_copies_equal[lane] = 1'b1;
      for (int copy = 1; copy < NODE_COPIES; copy++) begin
        node_copies_equal[lane] &= (node_en[lane][copy] == node_en[lane][0]) &&
            (node_addr[lane][copy] == node_addr[lane][0]);
      end
      run_copies_equal[lane] = 1'b1;
      for (int copy = 1; copy < RUN_COPIES; copy++) begin
        run_copies_equal[lane] &= (run_en[lane][copy] == run_en[lane][0]) &&
            (run_addr[lane][copy] == run_addr[lane][0]);
      end
    end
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

  // Every copy of a lane read carries the same request
  a_node_copies :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) &node_copies_equal);

  a_run_copies :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) &run_copies_equal);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_pool gr_pool_chk #(
    .LEVEL(LEVEL)
) u_chk (
    .clk       (clk),
    .rst       (&rst),
    .init_done (init_done),
    .node_write(ctl.node_en && ctl.node_we),
    .run_write (ctl.run_en && ctl.run_we),
    .node_en   ({rd1.node_en, rd0.node_en}),
    .node_addr ({rd1.node_addr, rd0.node_addr}),
    .run_en    ({rd1.run_en, rd0.run_en}),
    .run_addr  ({rd1.run_addr, rd0.run_addr})
);
