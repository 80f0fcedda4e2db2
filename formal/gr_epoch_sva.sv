// Epoch counter assertions

module gr_epoch_sva
  import gr_pkg::*;
#(
    parameter int unsigned CNT_W = 8
) (
    input logic                            clk,
    input logic                            rst,
    input logic [  LANES-1:0]              admit,
    input logic [  LANES-1:0]              release_valid,
    input logic [  LANES-1:0][EPOCH_W-1:0] release_epoch,
    input logic [EPOCH_W-1:0]              epoch,
    input logic [ EPOCHS-1:0][  CNT_W-1:0] inflight
);

  localparam int unsigned SUM_W = CNT_W + 2;

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  for (genvar tag = 0; tag < EPOCHS; tag++) begin : g_tag
    logic [SUM_W-1:0] admitted;
    logic [SUM_W-1:0] released;

    // Count this cycle's admits and releases of the epoch
    always_comb begin
      admitted = '0;
      released = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (admit[lane] && (epoch == EPOCH_W'(tag))) begin
          admitted = admitted + 1'b1;
        end
        if (release_valid[lane] && (release_epoch[lane] == EPOCH_W'(tag))) begin
          released = released + 1'b1;
        end
      end
    end

    inflight_never_underflows :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (SUM_W'(inflight[tag]) + admitted) >= released);

    inflight_never_overflows :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (SUM_W'(inflight[tag]) + admitted) <= SUM_W'((1 << CNT_W) - 1));
  end

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_alloc_epoch gr_epoch_sva #(
    .CNT_W(CNT_W)
) u_epoch_sva (
    .clk          (clk),
    .rst          (&rst),
    .admit        (admit),
    .release_valid(release_valid),
    .release_epoch(release_epoch),
    .epoch        (epoch_q),
    .inflight     (count_q)
);
