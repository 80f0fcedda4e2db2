// ACL classifier of one lane

module gr_acl_lane
  import gr_pkg::*;
  import gr_acl_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Key, in the cycle its token enters level 0
    input logic                  key_valid,
    input acl_match_key_t        key,
    input logic           [15:0] key_bytes,

    // Table state from the rule engine
    input acl_tuple_t  [   ACL_TABLES-1:0]      tuple,
    input logic                                 committed_gen,
    input logic        [   ACL_TABLES-1:0][1:0] wr_en,
    input logic        [ACL_BUCKET_AW-1:0]      wr_bucket,
    input acl_bucket_t                          wr_data,

    // Key to the stash compares in the snapshot cycle, and their picks
    output acl_match_key_t                                      stash_key,
    input  acl_cand_t      [ACL_TABLES-1:0][ACL_STASH_KEEP-1:0] stash_cand,

    // Winner, ACL_WIN_CYCLES after the key
    output logic             win_valid,
    output acl_cand_t        winner,
    output logic      [15:0] win_bytes
);

  localparam int unsigned CANDS = ACL_LANE_CANDS;
  localparam int unsigned COPIES = ACL_READ_COPIES;

  logic           [ ACL_WIN_CYCLES:1]                                         valid_q;
  acl_match_key_t [ACL_DATA_CYCLES:1]                                         key_q;
  logic           [ ACL_WIN_CYCLES:1][               15:0]                    bytes_q;
  logic           [       COPIES-1:0]                                         read_valid;
  logic           [   ACL_TABLES-1:0][COPIES-1:0][1:0][ACL_BUCKET_AW-1:0]     bucket;
  acl_bucket_t    [   ACL_TABLES-1:0][                1:0]                    bucket_data;
  acl_cand_t      [   ACL_TABLES-1:0][      ACL_SLOTS-1:0]                    slot_cand;
  acl_cand_t      [   ACL_TABLES-1:0][ACL_TABLE_CANDS-1:0]                    table_cand;

  // Carry the valid bits to the winner
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ACL_WIN_CYCLES-1:1], key_valid};
    end
  end

  // Carry the key to the compare and its length to the winner
  always_ff @(posedge clk) begin
    key_q   <= {key_q[ACL_DATA_CYCLES-1:1], key};
    bytes_q <= {bytes_q[ACL_WIN_CYCLES-1:1], key_bytes};
  end

  assign stash_key = key_q[ACL_SAMPLE_CYCLES];

  // Give each read copy its own enable
  // The first copy takes the lookup's valid bit. The others register the
  // bit before it, so each enable reaches the tile groups of one cluster.
  assign read_valid[0] = valid_q[ACL_ADDR_CYCLES];

  for (genvar copy = 1; copy < COPIES; copy++) begin : g_read_valid
    (* keep *) logic valid_copy;

    (* keep *) always_ff @(posedge clk) begin
      if (rst[0]) begin
        valid_copy <= 1'b0;
      end else begin
        valid_copy <= valid_q[ACL_ADDR_CYCLES-1];
      end
    end

    assign read_valid[copy] = valid_copy;
  end

  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    gr_acl_hash #(
        .COPIES(COPIES)
    ) u_hash (
        .clk   (clk),
        .tuple (tuple[table_index]),
        .key   (key_q[1]),
        .bucket(bucket[table_index])
    );

    // Read both ways, which sample their tiles in the snapshot cycle
    for (genvar way = 0; way < 2; way++) begin : g_way
      logic [COPIES-1:0][ACL_BUCKET_AW-1:0] way_bucket;

      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        assign way_bucket[copy] = bucket[table_index][copy][way];
      end

      gr_ram_1r1w #(
          .WIDTH      (ACL_BUCKET_BITS),
          .DEPTH      (ACL_BUCKETS),
          .WR_LAT     (ACL_WR_LAT),
          .READ_COPIES(COPIES),
          .RD_LAT     (ACL_RD_LAT)
      ) u_ram (
          .clk  (clk),
          .rst  (rst[(1+table_index/8)%RESETS]),
          .we   (wr_en[table_index][way]),
          .waddr(wr_bucket),
          .wdata(wr_data),
          .re   (read_valid),
          .raddr(way_bucket),
          .rdata(bucket_data[table_index][way])
      );
    end

    gr_acl_table u_table (
        .clk          (clk),
        .committed_gen(committed_gen),
        .bucket_data  (bucket_data[table_index]),
        .bucket_key   (key_q[ACL_DATA_CYCLES]),
        .cand         (slot_cand[table_index])
    );

    assign table_cand[table_index] = {stash_cand[table_index], slot_cand[table_index]};
  end

  // Pick two levels per cycle across the tables
  for (genvar stage = 0; stage <= ACL_TREE_STAGES; stage++) begin : g_stage
    localparam int unsigned WIDTH = (CANDS + (1 << (2 * stage)) - 1) >> (2 * stage);

    acl_cand_t [WIDTH-1:0] cand;

    if (stage == 0) begin : g_in
      assign cand = table_cand;
    end else begin : g_pick
      localparam int unsigned PREV = (CANDS + (1 << (2 * stage - 2)) - 1) >> (2 * stage - 2);

      acl_cand_t [WIDTH-1:0] pick;

      gr_acl_reduce #(
          .COUNT (PREV),
          .ROUNDS(2)
      ) u_reduce (
          .in (g_stage[stage-1].cand),
          .out(pick)
      );

      always_ff @(posedge clk) begin
        cand <= pick;
      end
    end
  end

  assign win_valid = valid_q[ACL_WIN_CYCLES];
  assign winner    = g_stage[ACL_TREE_STAGES].cand[0];
  assign win_bytes = bytes_q[ACL_WIN_CYCLES];

endmodule
