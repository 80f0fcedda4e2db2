// Behavioural next-hop and bucket tables

module gr_nhop_upd_tables
  import gr_pkg::*;
(
    input logic                clk,
          gr_nhop_wr_if.tables wr
);

  localparam int unsigned BUCKET_WORDS = GROUPS * BUCKETS;

  logic        [     NH_W-1:0] bucket_lane0   [BUCKET_WORDS];
  logic        [     NH_W-1:0] bucket_lane1   [BUCKET_WORDS];
  logic        [     NH_W-1:0] bucket_control [BUCKET_WORDS];
  logic        [NH_DATA_W-1:0] nh_lane0       [   NEXT_HOPS];
  logic        [NH_DATA_W-1:0] nh_lane1       [   NEXT_HOPS];
  int unsigned                 port_conflicts;
  int unsigned                 bucket_writes;
  int unsigned                 nh_writes;

  // Start from stale contents, as after a power-up
  initial begin
    port_conflicts = 0;
    bucket_writes  = 0;
    nh_writes      = 0;
    for (int unsigned word = 0; word < BUCKET_WORDS; word++) begin
      bucket_lane0[word]   = NH_W'($urandom);
      bucket_lane1[word]   = bucket_lane0[word];
      bucket_control[word] = bucket_lane0[word];
    end
  end

  // Read a row of the control copy, garbage when idle or on a port conflict
  always @(posedge clk) begin
    for (int unsigned bank = 0; bank < RUN_BANKS; bank++) begin
      if (wr.bkt_re && !wr.bkt_we) begin
        wr.bkt_rdata[bank] <= bucket_control[{wr.bkt_row, RUN_BANK_W'(bank)}];
      end else begin
        wr.bkt_rdata[bank] <= NH_W'($urandom);
      end
    end
    if (wr.bkt_re && wr.bkt_we) begin
      port_conflicts <= port_conflicts + 1;
    end
  end

  // Write every copy in one cycle
  always @(posedge clk) begin
    if (wr.bkt_we) begin
      bucket_lane0[wr.bkt_addr] <= wr.bkt_wdata;
      bucket_lane1[wr.bkt_addr] <= wr.bkt_wdata;
      bucket_control[wr.bkt_addr] <= wr.bkt_wdata;
      bucket_writes <= bucket_writes + 1;
    end
    if (wr.nh_we) begin
      nh_lane0[wr.nh_addr] <= wr.nh_wdata;
      nh_lane1[wr.nh_addr] <= wr.nh_wdata;
      nh_writes <= nh_writes + 1;
    end
  end

endmodule
