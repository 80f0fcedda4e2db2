// Behavioural next-hop and bucket tables

module gr_nhop_upd_tables
  import gr_pkg::*;
#(
    parameter int unsigned BKT_WR_LAT = 1,
    parameter int unsigned NH_WR_LAT  = 1
) (
    input logic                clk,
          gr_nhop_wr_if.tables wr
);

  localparam int unsigned BUCKET_WORDS = GROUPS * BUCKETS;
  localparam int unsigned PIPE_DEPTH = 4;

  typedef struct packed {
    logic                            valid;
    logic [BUCKET_AW-1:0]            addr;
    logic [NH_W-1:0]                 data;
  } bucket_write_t;

  typedef struct packed {
    logic                 valid;
    logic [NH_W-1:0]      addr;
    logic [NH_DATA_W-1:0] data;
  } nh_write_t;

  typedef struct packed {
    logic                            valid;
    logic [BUCKET_AW-RUN_BANK_W-1:0] row;
  } row_read_t;

  logic          [     NH_W-1:0] bucket_lane0   [BUCKET_WORDS];
  logic          [     NH_W-1:0] bucket_lane1   [BUCKET_WORDS];
  logic          [     NH_W-1:0] bucket_control [BUCKET_WORDS];
  logic          [NH_DATA_W-1:0] nh_lane0       [   NEXT_HOPS];
  logic          [NH_DATA_W-1:0] nh_lane1       [   NEXT_HOPS];
  int unsigned                   port_conflicts;
  int unsigned                   bucket_writes;
  int unsigned                   nh_writes;

  // Requests on their way to the arrays, stage k presented k + 1 cycles ago
  // A request presented in cycle t reaches the array at the end of cycle
  // t + WR_LAT - 1, and a row read returns one cycle after that.
  bucket_write_t                 bucket_pipe    [  PIPE_DEPTH];
  nh_write_t                     nh_pipe        [  PIPE_DEPTH];
  row_read_t                     row_pipe       [  PIPE_DEPTH];
  bucket_write_t                 bucket_now;
  nh_write_t                     nh_now;
  row_read_t                     row_now;
  bucket_write_t                 bucket_land;
  nh_write_t                     nh_land;
  row_read_t                     row_sample;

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
    for (int unsigned stage = 0; stage < PIPE_DEPTH; stage++) begin
      bucket_pipe[stage] = '0;
      nh_pipe[stage]     = '0;
      row_pipe[stage]    = '0;
    end
  end

  assign bucket_now = '{valid: wr.bkt_we, addr: wr.bkt_addr, data: wr.bkt_wdata};
  assign nh_now = '{valid: wr.nh_we, addr: wr.nh_addr, data: wr.nh_wdata};
  assign row_now = '{valid: wr.bkt_re && !wr.bkt_we, row: wr.bkt_row};

  assign bucket_land = (BKT_WR_LAT == 1) ? bucket_now : bucket_pipe[(BKT_WR_LAT>1)?BKT_WR_LAT-2:0];
  assign nh_land = (NH_WR_LAT == 1) ? nh_now : nh_pipe[(NH_WR_LAT>1)?NH_WR_LAT-2:0];
  assign row_sample = (BKT_WR_LAT == 1) ? row_now : row_pipe[(BKT_WR_LAT>1)?BKT_WR_LAT-2:0];

  // Bucket writes of a group that reach the array after the current cycle
  // A guard written in the cycle before must not see any.
  function automatic int unsigned bucket_writes_pending(int unsigned group);
    int unsigned count;
    count = 0;
    for (int stage = 0; stage + 1 < BKT_WR_LAT; stage++) begin
      if (bucket_pipe[stage].valid && (int'(bucket_pipe[stage].addr[BUCKET_AW-1:BUCKET_W]) == int'(group))) begin
        count++;
      end
    end
    return count;
  endfunction

  // Writes that reach an array after the end of the current cycle
  function automatic int unsigned writes_after_now();
    int unsigned count;
    count = 0;
    for (int stage = 0; stage + 2 < BKT_WR_LAT; stage++) begin
      count += bucket_pipe[stage].valid ? 1 : 0;
    end
    for (int stage = 0; stage + 2 < NH_WR_LAT; stage++) begin
      count += nh_pipe[stage].valid ? 1 : 0;
    end
    count += (BKT_WR_LAT > 1 && bucket_now.valid) ? 1 : 0;
    count += (NH_WR_LAT > 1 && nh_now.valid) ? 1 : 0;
    return count;
  endfunction

  always @(posedge clk) begin
    if (wr.bkt_re && wr.bkt_we) begin
      port_conflicts <= port_conflicts + 1;
    end

    bucket_pipe[0] <= bucket_now;
    nh_pipe[0]     <= nh_now;
    row_pipe[0]    <= row_now;
    for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
      bucket_pipe[stage] <= bucket_pipe[stage-1];
      nh_pipe[stage]     <= nh_pipe[stage-1];
      row_pipe[stage]    <= row_pipe[stage-1];
    end

    // Read a row of the control copy, garbage in every other cycle
    // The read samples the array before a write that lands with it.
    for (int unsigned bank = 0; bank < RUN_BANKS; bank++) begin
      if (row_sample.valid) begin
        wr.bkt_rdata[bank] <= bucket_control[{row_sample.row, RUN_BANK_W'(bank)}];
      end else begin
        wr.bkt_rdata[bank] <= NH_W'($urandom);
      end
    end

    // Write every copy in one cycle
    if (bucket_land.valid) begin
      bucket_lane0[bucket_land.addr] <= bucket_land.data;
      bucket_lane1[bucket_land.addr] <= bucket_land.data;
      bucket_control[bucket_land.addr] <= bucket_land.data;
      bucket_writes <= bucket_writes + 1;
    end
    if (nh_land.valid) begin
      nh_lane0[nh_land.addr] <= nh_land.data;
      nh_lane1[nh_land.addr] <= nh_land.data;
      nh_writes <= nh_writes + 1;
    end
  end

endmodule
