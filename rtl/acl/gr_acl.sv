// ACL classifier

module gr_acl
  import gr_pkg::*;
  import gr_ram_pkg::*;
  import gr_acl_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,
          gr_acl_key_if.acl key,
          gr_acl_tbl_if.acl tbl,
          gr_acl_res_if.acl res,
          gr_cnt_if.acl     cnt
);

  localparam int unsigned DELAY = ACL_RES_CYCLES - ACL_WIN_CYCLES;
  localparam int unsigned RES_W = $bits(acl_res_t);

  logic           [ACL_TABLES-1:0][           1:0]                     wr_en;
  logic           [     LANES-1:0]                                     win_valid;
  acl_cand_t      [     LANES-1:0]                                     winner;
  logic           [     LANES-1:0][          15:0]                     win_bytes;
  acl_res_t       [     LANES-1:0]                                     win_res;

  acl_match_key_t [     LANES-1:0]                                     stash_key;
  acl_cand_t      [ACL_TABLES-1:0][     LANES-1:0][ACL_STASH_KEEP-1:0] table_stash_cand;
  acl_cand_t      [     LANES-1:0][ACL_TABLES-1:0][ACL_STASH_KEEP-1:0] lane_stash_cand;

  if (ACL_WIN_CYCLES > ACL_RES_CYCLES) begin : g_too_slow
    $error("ACL winner arrives after the resolve stage");
  end

  // Steer the bucket write to its table and way, or to all of them
  always_comb begin
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      for (int way = 0; way < 2; way++) begin
        wr_en[table_index][way] = tbl.wr_en && (tbl.wr_all ||
            ((tbl.wr_table == ACL_TABLE_W'(table_index)) && (tbl.wr_way == way[0])));
      end
    end
  end

  // Spread the reset copies over the stashes and the lanes
  logic [ACL_RESETS-1:0] group_rst;

  for (genvar group = 0; group < ACL_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  // Keep the stashes beside the compares of both lanes
  gr_acl_stash_bank #(
      .RESETS(ACL_STASH_RESETS)
  ) u_stash_bank (
      .clk          (clk),
      .rst          (group_rst[1+:ACL_STASH_RESETS]),
      .wr_en        (tbl.stash_wr_en),
      .wr_table     (tbl.wr_table),
      .wr_index     (tbl.stash_wr_index),
      .wr_data      (tbl.stash_wr_data),
      .rd_en        (tbl.stash_rd_en),
      .rd_table     (tbl.stash_rd_table),
      .rd_index     (tbl.stash_rd_index),
      .rd_data      (tbl.stash_rd_data),
      .committed_gen(tbl.committed_gen),
      .key          (stash_key),
      .cand         (table_stash_cand)
  );

  // Regroup the candidates by lane
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_stash_cand[lane][table_index] = table_stash_cand[table_index][lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Reserved key bits are not classified
    /* verilator lint_off UNUSEDSIGNAL */
    key_t           lane_key;
    /* verilator lint_on UNUSEDSIGNAL */
    acl_match_key_t match_key;

    assign lane_key = key.key[lane];

    always_comb begin
      match_key.vrf      = lane_key.vrf;
      match_key.family   = lane_key.family;
      match_key.src      = lane_key.src;
      match_key.dst      = lane_key.dst;
      match_key.src_port = lane_key.src_port;
      match_key.dst_port = lane_key.dst_port;
      match_key.protocol = lane_key.protocol;
      match_key.dscp     = lane_key.dscp;
      match_key.prio     = lane_key.prio;
    end

    gr_acl_lane #(
        .RESETS(ACL_LANE_RESETS)
    ) u_lane (
        .clk          (clk),
        .rst          (group_rst[1+ACL_STASH_RESETS+lane*ACL_LANE_RESETS+:ACL_LANE_RESETS]),
        .key_valid    (key.valid[lane]),
        .key          (match_key),
        .key_bytes    (lane_key.pkt_len),
        .tuple        (tbl.tuple),
        .committed_gen(tbl.committed_gen),
        .wr_en        (wr_en),
        .wr_bucket    (tbl.wr_bucket),
        .wr_data      (tbl.wr_data),
        .stash_key    (stash_key[lane]),
        .stash_cand   (lane_stash_cand[lane]),
        .win_valid    (win_valid[lane]),
        .winner       (winner[lane]),
        .win_bytes    (win_bytes[lane])
    );

    // Count every hit once, straight from the winner
    assign cnt.inc_valid[lane] = win_valid[lane] && winner[lane].valid;
    assign cnt.inc_id[lane]    = winner[lane].id;
    assign cnt.inc_bytes[lane] = win_bytes[lane];

    always_comb begin
      win_res[lane].hit     = winner[lane].valid;
      win_res[lane].action  = winner[lane].action;
      win_res[lane].target  = winner[lane].target;
      win_res[lane].tclass  = winner[lane].tclass;
      win_res[lane].rule_id = winner[lane].id;
    end
  end

  // Hold the results until the token reaches the resolve stage
  // The ring's latencies are taken at the longest depth it could have, so the
  // depth that follows from them never needs a slower tree. A read faster
  // than the write needs a ring deeper than the difference, or it samples an
  // entry before the write of one lap earlier has landed.
  localparam int unsigned RING_WR_LAT = (DELAY > 1) ? ram_1r1w_lat(LANES * RES_W, DELAY - 1) : 1;
  localparam int unsigned RING_RD_LAT = (DELAY > 1) ? ram_1r1w_rd_lat(
      LANES * RES_W, DELAY - 1, 1
  ) : 1;
  localparam int unsigned RING_MIN_DEPTH =
      (RING_WR_LAT > RING_RD_LAT + 1) ? RING_WR_LAT - RING_RD_LAT + 1 : 2;

  if (DELAY == 0) begin : g_direct
    assign res.res = win_res;
  end else if (DELAY < RING_RD_LAT + RING_MIN_DEPTH) begin : g_register
    acl_res_t [DELAY-1:0][LANES-1:0] line_q;

    always_ff @(posedge clk) begin
      line_q[0] <= win_res;
      for (int stage = 1; stage < DELAY; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
    end

    assign res.res = line_q[DELAY-1];
  end else begin : g_ring
    // The ring reads the entry that it overwrites in the same cycle, and the
    // read latency adds the last cycles of the delay.
    localparam int unsigned DEPTH = DELAY - RING_RD_LAT;
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [AW-1:0] pointer;

    always_ff @(posedge clk) begin
      if (group_rst[0] || (pointer == AW'(DEPTH - 1))) begin
        pointer <= '0;
      end else begin
        pointer <= pointer + 1'b1;
      end
    end

    gr_ram_1r1w #(
        .WIDTH (LANES * RES_W),
        .DEPTH (DEPTH),
        .WR_LAT(RING_WR_LAT),
        .RD_LAT(RING_RD_LAT)
    ) u_ring (
        .clk  (clk),
        .rst  (group_rst[0]),
        .we   (1'b1),
        .waddr(pointer),
        .wdata(win_res),
        .re   (1'b1),
        .raddr(pointer),
        .rdata(res.res)
    );
  end

endmodule
