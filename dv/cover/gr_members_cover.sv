// ECMP member move cover points

module gr_members_cover #(
    parameter int unsigned BUCKETS = 128
) (
    input logic               clk,
    input logic               rst,
    input logic               take_valid,
    input logic               take_above,
    input logic               take_ok,
    input logic               give_valid,
    input logic [BUCKETS-1:0] below_quota,
    input logic [BUCKETS-1:0] at_quota
);

  first_pass_move :
  cover property (@(posedge clk) disable iff (rst) take_valid && take_above && take_ok);
  second_pass_move :
  cover property (@(posedge clk) disable iff (rst) take_valid && !take_above && take_ok);
  remove_gives_at_quota :
  cover property (@(posedge clk) disable iff (rst) give_valid && below_quota == '0 && at_quota != '0);

endmodule

bind gr_nhop_upd_members gr_members_cover u_members_cover (
    .clk        (clk),
    .rst        (rst),
    .take_valid (take_valid),
    .take_above (take_above),
    .take_ok    (take_ok),
    .give_valid (give_valid),
    .below_quota(below_quota),
    .at_quota   (at_quota)
);
