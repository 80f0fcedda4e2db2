// ACL stash of one table

module gr_acl_stash
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Index of the table, an input rather than a parameter so that every
    // table's stash is the same module for synthesis
    input logic [ACL_TABLE_W-1:0] table_id,

    // Entry write from the rule engine, landing ACL_WR_LAT cycles later
    input logic                        wr_en,
    input logic      [ACL_TABLE_W-1:0] wr_table,
    input logic      [ACL_STASH_W-1:0] wr_index,
    input acl_slot_t                   wr_data,

    // Entry read, held from ACL_CTL_RD_LAT cycles later
    // The data is zero while the last read was of another table.
    input  logic                        rd_en,
    input  logic      [ACL_TABLE_W-1:0] rd_table,
    input  logic      [ACL_STASH_W-1:0] rd_index,
    output acl_slot_t                   rd_data,

    // Keys of both lanes and the generation, in the snapshot cycle
    input logic                       committed_gen,
    input acl_match_key_t [LANES-1:0] key,

    // Stash candidates of each lane, when the lane's slot picks are made
    output acl_cand_t [LANES-1:0][ACL_STASH_KEEP-1:0] cand
);

  localparam int unsigned STAGES = ACL_WR_LAT - 1;
  localparam int unsigned STASH_HALF = (ACL_STASH + 1) / 2;
  localparam int unsigned SKEW = ACL_DATA_CYCLES - ACL_SAMPLE_CYCLES;

  logic                        array_wr_en;
  logic      [ACL_STASH_W-1:0] array_wr_index;
  acl_slot_t                   array_wr_data;
  logic                        array_rd_en;
  logic                        array_rd_own;
  logic      [ACL_STASH_W-1:0] array_rd_index;
  acl_slot_t [  ACL_STASH-1:0] entries;

  if (ACL_CTL_RD_LAT != ACL_WR_LAT) begin : g_bad_latency
    $error("The stash read port answers in the write latency");
  end

  if (ACL_DATA_CYCLES <= ACL_SAMPLE_CYCLES) begin : g_bad_sample
    $error("The stash must be sampled before the bucket data returns");
  end

  // Take the requests of this table through the input stages
  // The stage registers load only for this table, so each one drives the
  // entries of one table instead of the whole stash.
  if (STAGES == 0) begin : g_direct
    assign array_wr_en    = wr_en && (wr_table == table_id);
    assign array_wr_index = wr_index;
    assign array_wr_data  = wr_data;
    assign array_rd_en    = rd_en;
    assign array_rd_own   = rd_table == table_id;
    assign array_rd_index = rd_index;
  end else begin : g_stage
    logic      [STAGES-1:0]                  wr_en_q;
    logic      [STAGES-1:0][ACL_STASH_W-1:0] wr_index_q;
    acl_slot_t [STAGES-1:0]                  wr_data_q;
    logic      [STAGES-1:0]                  rd_en_q;
    logic      [STAGES-1:0]                  rd_own_q;
    logic      [STAGES-1:0][ACL_STASH_W-1:0] rd_index_q;
    logic                                    wr_own;
    logic                                    rd_own;

    assign wr_own = wr_en && (wr_table == table_id);
    assign rd_own = rd_en && (rd_table == table_id);

    always_ff @(posedge clk) begin
      if (rst) begin
        wr_en_q <= '0;
        rd_en_q <= '0;
      end else begin
        wr_en_q[0] <= wr_own;
        rd_en_q[0] <= rd_en;
        for (int stage = 1; stage < STAGES; stage++) begin
          wr_en_q[stage] <= wr_en_q[stage-1];
          rd_en_q[stage] <= rd_en_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (wr_own) begin
        wr_index_q[0] <= wr_index;
        wr_data_q[0]  <= wr_data;
      end
      if (rd_en) begin
        rd_own_q[0] <= rd_own;
      end
      if (rd_own) begin
        rd_index_q[0] <= rd_index;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (wr_en_q[stage-1]) begin
          wr_index_q[stage] <= wr_index_q[stage-1];
          wr_data_q[stage]  <= wr_data_q[stage-1];
        end
        if (rd_en_q[stage-1]) begin
          rd_own_q[stage] <= rd_own_q[stage-1];
        end
        if (rd_en_q[stage-1] && rd_own_q[stage-1]) begin
          rd_index_q[stage] <= rd_index_q[stage-1];
        end
      end
    end

    assign array_wr_en    = wr_en_q[STAGES-1];
    assign array_wr_index = wr_index_q[STAGES-1];
    assign array_wr_data  = wr_data_q[STAGES-1];
    assign array_rd_en    = rd_en_q[STAGES-1];
    assign array_rd_own   = rd_own_q[STAGES-1];
    assign array_rd_index = rd_index_q[STAGES-1];
  end

  // Keep the entries
  // Only the state of each entry is reset, the rule is ignored while free.
  for (genvar entry = 0; entry < ACL_STASH; entry++) begin : g_entry
    logic hit;

    assign hit = array_wr_en && (array_wr_index == ACL_STASH_W'(entry));

    always_ff @(posedge clk) begin
      if (rst) begin
        entries[entry].state <= SLOT_FREE;
      end else if (hit) begin
        entries[entry].state <= array_wr_data.state;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        entries[entry].gen  <= array_wr_data.gen;
        entries[entry].rule <= array_wr_data.rule;
      end
    end
  end

  // Register the entry read, before this cycle's write lands
  // A read of another table clears the data, so the classifier returns the
  // OR of every table's read data.
  always_ff @(posedge clk) begin
    if (array_rd_en) begin
      rd_data <= array_rd_own ? entries[array_rd_index] : '0;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    acl_check_t [     ACL_STASH-1:0]                     check;
    acl_cand_t  [     ACL_STASH-1:0]                     resolved;
    acl_cand_t  [    STASH_HALF-1:0]                     half;
    acl_cand_t  [    STASH_HALF-1:0]                     half_q;
    acl_cand_t  [ACL_STASH_KEEP-1:0]                     keep;
    acl_cand_t  [          SKEW-1:0][ACL_STASH_KEEP-1:0] keep_q;

    // Compare every entry in the snapshot cycle
    always_ff @(posedge clk) begin
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        check[entry] <= acl_compare(entries[entry], committed_gen, key[lane]);
      end
    end

    // Finish the compare and pick one level
    always_comb begin
      for (int entry = 0; entry < ACL_STASH; entry++) begin
        resolved[entry] = acl_resolve(check[entry]);
      end
    end

    gr_acl_reduce #(
        .COUNT (ACL_STASH),
        .ROUNDS(1)
    ) u_first (
        .in (resolved),
        .out(half)
    );

    // Pick two more levels
    always_ff @(posedge clk) begin
      half_q <= half;
    end

    gr_acl_reduce #(
        .COUNT (STASH_HALF),
        .ROUNDS(2)
    ) u_next (
        .in (half_q),
        .out(keep)
    );

    // Hold the picks until the bucket slots of the lane catch up
    always_ff @(posedge clk) begin
      keep_q[0] <= keep;
      for (int stage = 1; stage < SKEW; stage++) begin
        keep_q[stage] <= keep_q[stage-1];
      end
    end

    assign cand[lane] = keep_q[SKEW-1];
  end

endmodule
