// Rule counter cover points

module gr_cnt_cover
  import gr_pkg::*;
(
    input logic                              clk,
    input logic                              rst,
    input logic [LANES-1:0]                  inc_valid,
    input logic [LANES-1:0][RULE_ID_W-1:0]   inc_id,
    input logic                              read_busy,
    input logic [RULE_ID_W-1:0]              read_id
);

  wire same_rule = inc_valid[0] && inc_valid[1] && inc_id[0] == inc_id[1];

  double_increment :
  cover property (@(posedge clk) disable iff (rst) same_rule);
  read_during_increments :
  cover property (@(posedge clk) disable iff (rst) read_busy && same_rule && inc_id[0] == read_id);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_cnt gr_cnt_cover u_cnt_cover (
    .clk      (clk),
    .rst      (&rst),
    .inc_valid(inc.inc_valid),
    .inc_id   (inc.inc_id),
    .read_busy(state == ST_READ || state == ST_ISSUE || state == ST_LOAD),
    .read_id  (read_id)
);
