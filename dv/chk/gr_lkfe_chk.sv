// Key intake checker

module gr_lkfe_chk
  import gr_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    rst,
    input logic                                                    init_done,
    input logic    [  LANES-1:0]                                   key_tvalid,
    input logic    [  LANES-1:0]                                   key_tready,
    input key_t    [  LANES-1:0]                                   key_tdata,
    input logic    [  LANES-1:0]                                   token_valid,
    input lookup_t [  LANES-1:0]                                   token,
    input logic    [EPOCH_W-1:0]                                   epoch,
    input logic    [  LANES-1:0]                                   admit,
    input logic    [  LANES-1:0]                                   credit_in,
    input logic    [  LANES-1:0][$clog2(RESULT_QUEUE_DEPTH+1)-1:0] credits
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

  localparam int unsigned CREDIT_W = $clog2(RESULT_QUEUE_DEPTH + 1);

  // Initialization stays done until the next reset
  a_init_done_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) init_done |=> init_done || rst);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Source holds a beat until it is taken
    // In the block the key ports close as soon as rst rises, and this unit's
    // own reset follows RESET_STAGES cycles later, so a waiting key can vanish
    // in that window. A withdrawn or changed key therefore fails only when no
    // reset reaches the unit within RESET_STAGES cycles.
    logic                    waiting_q;
    key_t                    data_q;
    logic [RESET_STAGES-1:0] withdrawn_q;
    logic [RESET_STAGES-1:0] changed_q;

    always_ff @(posedge clk) begin
      if (rst || !reset_seen) begin
        waiting_q   <= 1'b0;
        withdrawn_q <= '0;
        changed_q   <= '0;
      end else begin
        waiting_q   <= key_tvalid[lane] && !key_tready[lane];
        data_q      <= key_tdata[lane];
        withdrawn_q <= {withdrawn_q[RESET_STAGES-2:0], waiting_q && !key_tvalid[lane]};
        changed_q   <= {changed_q[RESET_STAGES-2:0], waiting_q && key_tdata[lane] != data_q};
      end
    end

    a_key_valid_held :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !withdrawn_q[RESET_STAGES-1]);

    a_key_data_stable :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !changed_q[RESET_STAGES-1]);

    // No beat is taken in reset or before initialization
    a_key_ready_reset :
    assert property (@(posedge clk) rst |-> !key_tready[lane]);

    a_key_ready_init :
    assert property (@(posedge clk) key_tready[lane] |-> init_done);

    // Credits stay within the queue depth
    a_credit_max :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        credits[lane] <= CREDIT_W'(RESULT_QUEUE_DEPTH));

    a_credit_no_wrap :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        credit_in[lane] && !admit[lane] |-> credits[lane] != CREDIT_W'(RESULT_QUEUE_DEPTH));

    a_credit_needed :
    assert property (@(posedge clk) admit[lane] |-> credits[lane] != '0);

    // Every token is admitted, tagged and starts clean
    a_admit_token :
    assert property (@(posedge clk) admit[lane] == token_valid[lane]);

    a_admit_reset :
    assert property (@(posedge clk) rst |-> !admit[lane]);

    a_token_epoch :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        token_valid[lane] |-> token[lane].epoch == epoch);

    a_token_clean :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        token_valid[lane] |-> !token[lane].done && (token[lane].run == '0) &&
        !token[lane].dflt_valid && (token[lane].dflt_target == '0));
  end

endmodule

bind gr_lkfe gr_lkfe_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .init_done  (csr.init_done),
    .key_tvalid (key_tvalid),
    .key_tready (key_tready),
    .key_tdata  (key_tdata),
    .token_valid(token_valid),
    .token      (token),
    .epoch      (epoch.epoch),
    .admit      (epoch.admit),
    .credit_in  (credit.credit),
    .credits    ({g_lane[1].credits, g_lane[0].credits})
);
