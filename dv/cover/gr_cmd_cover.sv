// Completion queue cover point

module gr_cmd_cover #(
    parameter int unsigned DEPTH = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     cmd_tvalid,
    input logic                     cmd_tready,
    input logic [$clog2(DEPTH+1)-1:0] cpl_count
);

  completion_queue_full :
  cover property (@(posedge clk) disable iff (rst)
      32'(cpl_count) == DEPTH && cmd_tvalid && !cmd_tready);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_cmd gr_cmd_cover u_cmd_cover (
    .clk       (clk),
    .rst       (&rst),
    .cmd_tvalid(cmd_tvalid),
    .cmd_tready(cmd_tready),
    .cpl_count (cpl_count)
);
