// Next-hop and ECMP update engine checker

module gr_nhop_upd_chk
  import gr_pkg::*;
#(
    parameter int unsigned BKT_WR_LAT = 1,
    parameter int unsigned NH_WR_LAT  = 1,
    parameter int unsigned ROW_LAT    = 1,
    parameter int unsigned SLOT_LAT   = 1,
    parameter int unsigned COUNT_LAT  = 1
) (
    input logic               clk,
    input logic               rst,
    input logic               cmd_valid,
    input logic               cmd_ready,
    input cmd_t               cmd_data,
    input logic               cpl_valid,
    input logic               cpl_ready,
    input cpl_t               cpl_data,
    input logic               init_done,
    input logic               bkt_we,
    input logic               bkt_re,
    input logic               nh_we,
    input logic [ GROUPS-1:0] group_live,
    input logic               count_we,
    input logic [GROUP_W-1:0] count_addr,
    input logic [ BUCKET_W:0] count_wdata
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

  // Longest command, a member add with two passes after the scan
  localparam int unsigned MAX_CYCLES =
      3 * BUCKETS + 8 + COUNT_LAT + ROW_LAT + BKT_WR_LAT + 2 * (SLOT_LAT - 1);
  localparam int unsigned AGE_W = $clog2(MAX_CYCLES + 2);
  localparam int unsigned WRITE_AGE_W = 4;
  localparam logic [WRITE_AGE_W-1:0] WRITE_AGE_MAX = '1;

  logic [WRITE_AGE_W-1:0] bkt_age;
  logic [WRITE_AGE_W-1:0] bkt_age_q;
  logic [WRITE_AGE_W-1:0] nh_age;
  logic [WRITE_AGE_W-1:0] nh_age_q;
  logic [     GROUPS-1:0] group_live_q;
  logic                   live_watch;

  logic    [  AGE_W-1:0] age;
  logic                  outstanding;
  logic    [  TAG_W-1:0] outstanding_tag;
  opcode_e               outstanding_opcode;
  logic                  live_check;
  logic    [GROUP_W-1:0] live_group;
  logic                  live_expected;

  // Track the command in flight
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      outstanding <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        outstanding <= 1'b0;
      end
      if (cmd_valid && cmd_ready) begin
        outstanding <= 1'b1;
        outstanding_tag <= cmd_data.tag;
        outstanding_opcode <= cmd_data.opcode;
      end
    end
  end

  // Age the command until its completion is offered
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      age <= '0;
    end else if (outstanding && !cpl_valid && age != AGE_W'(MAX_CYCLES + 1)) begin
      age <= age + 1'b1;
    end
  end

  // Remember the last count write outside the sweep
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      live_check <= 1'b0;
    end else begin
      live_check <= count_we && init_done;
      live_group <= count_addr;
      live_expected <= (count_wdata != '0);
    end
  end

  // Count the cycles since each table was last written
  // A write presented in cycle t reaches its array at the end of cycle
  // t + WR_LAT - 1, which is where its age reaches WR_LAT - 1.
  assign bkt_age = bkt_we ? '0 : ((bkt_age_q == WRITE_AGE_MAX) ? bkt_age_q : bkt_age_q + 1'b1);
  assign nh_age  = nh_we ? '0 : ((nh_age_q == WRITE_AGE_MAX) ? nh_age_q : nh_age_q + 1'b1);

  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      bkt_age_q    <= WRITE_AGE_MAX;
      nh_age_q     <= WRITE_AGE_MAX;
      live_watch   <= 1'b0;
    end else begin
      bkt_age_q    <= bkt_age;
      nh_age_q     <= nh_age;
      live_watch   <= 1'b1;
    end
    group_live_q <= group_live;
  end

  // Check the latencies that the engine supports
  initial begin
    a_row_latency :
    assert (ROW_LAT >= 1 && ROW_LAT < RUN_BANKS)
    else $error("control row latency %0d leaves no time to stream a row", ROW_LAT);
    a_write_latency :
    assert (BKT_WR_LAT < 32'(WRITE_AGE_MAX) && NH_WR_LAT < 32'(WRITE_AGE_MAX))
    else $error("write latencies %0d and %0d beyond the checker's count", BKT_WR_LAT, NH_WR_LAT);
  end

  // No transfer in reset
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !cmd_ready && !cpl_valid);

  // Command handshake
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  a_cmd_after_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_ready |-> init_done);

  a_cmd_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_ready |-> !outstanding);

  // Completion handshake
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  a_cpl_has_command :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cpl_valid |-> outstanding);

  a_cpl_matches_command :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid |-> cpl_data.tag == outstanding_tag && cpl_data.opcode == outstanding_opcode);

  a_cpl_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) outstanding |-> age < AGE_W'(MAX_CYCLES));

  a_cpl_fields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid |-> cpl_data.level == '0 && cpl_data.data == '0 && cpl_data.reserved == '0);

  // Table ports
  a_control_single_port :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(bkt_re && bkt_we));

  a_quiet_during_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !init_done |-> !bkt_we && !bkt_re && !nh_we && !cpl_valid);

  a_live_clear_during_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !init_done |-> group_live == '0);

  a_live_follows_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      live_check |-> group_live[live_group] == live_expected);

  // Guards change only after the bucket writes they cover are in the arrays
  a_count_after_buckets :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      count_we && init_done |-> bkt_age >= WRITE_AGE_W'(BKT_WR_LAT - 1));

  a_live_after_buckets :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      live_watch && (group_live != group_live_q) |-> bkt_age_q >= WRITE_AGE_W'(BKT_WR_LAT - 1));

  // A completion comes only after the last table write is in its array
  a_cpl_after_writes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid |-> bkt_age >= WRITE_AGE_W'(BKT_WR_LAT - 1) && nh_age >= WRITE_AGE_W'(NH_WR_LAT - 1));

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_nhop_upd gr_nhop_upd_chk #(
    .BKT_WR_LAT(BKT_WR_LAT),
    .NH_WR_LAT (NH_WR_LAT),
    .ROW_LAT   (ROW_LAT),
    .SLOT_LAT  (SLOT_LAT),
    .COUNT_LAT (COUNT_LAT)
) u_nhop_upd_chk (
    .clk        (clk),
    .rst        (&rst),
    .cmd_valid  (cmd.cmd_valid),
    .cmd_ready  (cmd.cmd_ready),
    .cmd_data   (cmd.cmd_data),
    .cpl_valid  (cmd.cpl_valid),
    .cpl_ready  (cmd.cpl_ready),
    .cpl_data   (cmd.cpl_data),
    .init_done  (csr.nhop_init_done),
    .bkt_we     (wr.bkt_we),
    .bkt_re     (wr.bkt_re),
    .nh_we      (wr.nh_we),
    .group_live (wr.group_live),
    .count_we   (count_we),
    .count_addr (count_addr),
    .count_wdata(count_wdata)
);
