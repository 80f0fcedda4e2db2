// Next-hop resolve, tables and result queues

module gr_nhop
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input  logic                                        clk,
    input  logic [                          RESETS-1:0] rst,
           gr_lookup_if.dst                             in0,
           gr_lookup_if.dst                             in1,
           gr_acl_res_if.nhop                           acl,
           gr_epoch_if.nhop                             epoch,
           gr_credit_if.nhop                            credit,
           gr_cmd_if.engine                             cmd,
           gr_csr_if.nhop                               csr,
    output logic              [LANES-1:0]               res_valid,
    input  logic              [LANES-1:0]               res_ready,
    output logic              [LANES-1:0][RESULT_W-1:0] res_data
);

  localparam int unsigned BUCKET_ROWS = GROUPS * BUCKETS / RUN_BANKS;
  localparam int unsigned BUCKET_ROW_AW = BUCKET_AW - RUN_BANK_W;
  localparam int unsigned BUCKET_SLOTS = 4;
  localparam int unsigned BUCKET_SLOT_W = $clog2(BUCKET_SLOTS);
  localparam int unsigned BUCKET_WORDS = GROUPS * BUCKETS / BUCKET_SLOTS;

  // Table latencies
  // The lane copies and the control copy of the buckets share one write
  // latency, so every copy takes a bucket write in the same cycle. The lane
  // copies read at the natural latency of one read copy, which the resolve
  // stage must fit. The lane reads come as one copy per cluster, so they
  // skip the cluster registers. The control copy reads through its write
  // pipe.
  localparam int unsigned BKT_WR_LAT = max_lat(
      ram_pack_lat(NH_W, BUCKET_WORDS, BUCKET_SLOTS), ram_sp_lat(NH_W, BUCKET_ROWS)
  );
  localparam int unsigned BKT_RD_LAT = ram_pack_rd_lat(NH_W, BUCKET_WORDS, BUCKET_SLOTS, BKT_READ_COPIES);
  localparam int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS);
  localparam int unsigned NH_RD_LAT = ram_1r1w_rd_lat(NH_DATA_W, NEXT_HOPS, NH_READ_COPIES);

  gr_nhop_wr_if wr_if ();

  logic    [LANES-1:0] in_valid;
  lookup_t [LANES-1:0] in_token;
  logic    [LANES-1:0] ahead_valid;
  lookup_t [LANES-1:0] ahead_token;

  // Spread the reset copies over the submodules
  // Copy 0 resets the control copies of the bucket table, copies 1 to 4 the
  // two lanes and the rest the update engine.
  logic [NHOP_RESETS-1:0] group_rst;

  for (genvar group = 0; group < NHOP_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  // Update engine
  gr_nhop_upd #(
      .BKT_WR_LAT(BKT_WR_LAT),
      .NH_WR_LAT (NH_WR_LAT),
      .RESETS    (NHOP_UPD_RESETS)
  ) u_upd (
      .clk(clk),
      .rst(group_rst[5+:NHOP_UPD_RESETS]),
      .cmd(cmd),
      .wr (wr_if.upd),
      .csr(csr)
  );

  assign in_valid = {in1.valid, in0.valid};
  assign in_token = {in1.token, in0.token};
  assign ahead_valid = {in1.ahead_valid, in0.ahead_valid};
  assign ahead_token = {in1.ahead_token, in0.ahead_token};

  // Resolve, lane copies and result queue per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic    [BKT_READ_COPIES-1:0]                bkt_re;
    logic    [BKT_READ_COPIES-1:0][BUCKET_AW-1:0] bkt_addr;
    logic    [           NH_W-1:0]                bkt_rdata;
    logic    [ NH_READ_COPIES-1:0]                nh_re;
    logic    [ NH_READ_COPIES-1:0][     NH_W-1:0] nh_addr;
    logic    [      NH_DATA_W-1:0]                nh_rdata;
    logic    [BKT_READ_COPIES-1:0][BUCKET_AW-BUCKET_SLOT_W-1:0] bkt_word_addr;
    logic                    result_valid;
    result_t                 result;

    gr_nhop_lane #(
        .BKT_WR_LAT(BKT_WR_LAT),
        .BKT_COPIES(BKT_READ_COPIES),
        .BKT_RD_LAT(BKT_RD_LAT),
        .NH_WR_LAT (NH_WR_LAT),
        .NH_COPIES (NH_READ_COPIES),
        .NH_RD_LAT (NH_RD_LAT)
    ) u_resolve (
        .clk          (clk),
        .rst          (group_rst[1+2*lane]),
        .in_valid     (in_valid[lane]),
        .in_token     (in_token[lane]),
        .acl          (acl.res[lane]),
        .ahead_valid  (ahead_valid[lane]),
        .ahead_token  (ahead_token[lane]),
        .group_live   (wr_if.group_live),
        .bkt_re       (bkt_re),
        .bkt_addr     (bkt_addr),
        .bkt_rdata    (bkt_rdata),
        .nh_re        (nh_re),
        .nh_addr      (nh_addr),
        .nh_rdata     (nh_rdata),
        .release_valid(epoch.release_valid[lane]),
        .release_epoch(epoch.release_epoch[lane]),
        .out_valid    (result_valid),
        .out_result   (result)
    );

    // Bucket copy, four buckets to a tile word
    logic [  BUCKET_SLOTS-1:0]                    bkt_slot_we;
    logic [  BUCKET_SLOTS-1:0][         NH_W-1:0] bkt_slot_rdata;
    logic [    BKT_RD_LAT-1:0][BUCKET_SLOT_W-1:0] bkt_slot_q;

    for (genvar slot = 0; slot < BUCKET_SLOTS; slot++) begin : g_bkt_slot
      assign bkt_slot_we[slot] =
          wr_if.bkt_we && (wr_if.bkt_addr[BUCKET_SLOT_W-1:0] == BUCKET_SLOT_W'(slot));
    end

    for (genvar copy = 0; copy < BKT_READ_COPIES; copy++) begin : g_bkt_copy
      assign bkt_word_addr[copy] = bkt_addr[copy][BUCKET_AW-1:BUCKET_SLOT_W];
    end

    gr_ram_1r1w_pack #(
        .WIDTH(NH_W),
        .DEPTH(BUCKET_WORDS),
        .BANKS(BUCKET_SLOTS),
        .WR_LAT(BKT_WR_LAT),
        .READ_COPIES(BKT_READ_COPIES),
        .RD_LAT(BKT_RD_LAT)
    ) u_bkt_ram (
        .clk  (clk),
        .rst  (group_rst[1+2*lane]),
        .we   (bkt_slot_we),
        .waddr(wr_if.bkt_addr[BUCKET_AW-1:BUCKET_SLOT_W]),
        .wdata({BUCKET_SLOTS{wr_if.bkt_wdata}}),
        .re   (bkt_re),
        .raddr(bkt_word_addr),
        .rdata(bkt_slot_rdata)
    );

    // Carry the bucket's slot along with its read
    always_ff @(posedge clk) begin
      bkt_slot_q[0] <= bkt_addr[0][BUCKET_SLOT_W-1:0];
      for (int stage = 1; stage < BKT_RD_LAT; stage++) begin
        bkt_slot_q[stage] <= bkt_slot_q[stage-1];
      end
    end

    assign bkt_rdata = bkt_slot_rdata[bkt_slot_q[BKT_RD_LAT-1]];

    gr_ram_1r1w #(
        .WIDTH(NH_DATA_W),
        .DEPTH(NEXT_HOPS),
        .WR_LAT(NH_WR_LAT),
        .READ_COPIES(NH_READ_COPIES),
        .RD_LAT(NH_RD_LAT)
    ) u_nh_ram (
        .clk  (clk),
        .rst  (group_rst[1+2*lane]),
        .we   (wr_if.nh_we),
        .waddr(wr_if.nh_addr),
        .wdata(wr_if.nh_wdata),
        .re   (nh_re),
        .raddr(nh_addr),
        .rdata(nh_rdata)
    );

    gr_resq u_resq (
        .clk      (clk),
        .rst      (group_rst[2+2*lane]),
        .in_valid (result_valid),
        .in_data  (result),
        .out_valid(res_valid[lane]),
        .out_ready(res_ready[lane]),
        .out_data (res_data[lane])
    );

    // Return one credit per result taken at the port
    assign credit.credit[lane] = res_valid[lane] && res_ready[lane];
  end

  // Bucket control copy, one row of RUN_BANKS buckets per read
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bkt_bank
    localparam logic [RUN_BANK_W-1:0] BANK = RUN_BANK_W'(bank);

    logic bank_we;

    assign bank_we = wr_if.bkt_we && (wr_if.bkt_addr[RUN_BANK_W-1:0] == BANK);

    gr_ram_sp #(
        .WIDTH(NH_W),
        .DEPTH(BUCKET_ROWS),
        .WR_LAT(BKT_WR_LAT),
        .RD_LAT(BKT_WR_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (group_rst[0]),
        .en   (wr_if.bkt_re || bank_we),
        .we   (bank_we),
        .addr (bank_we ? wr_if.bkt_addr[RUN_BANK_W+:BUCKET_ROW_AW] : wr_if.bkt_row),
        .wdata(wr_if.bkt_wdata),
        .rdata(wr_if.bkt_rdata[bank])
    );
  end

endmodule
