// Old runs of a dense node, one row of entries per cycle

module gr_build_lanes
  import gr_pkg::*;
#(
    parameter int unsigned LAT_MAX = 1,
    parameter int unsigned LAT_W   = 1
) (
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic                                  load,
    input  node_t                                 node,
    input  logic  [                LAT_W-1:0]     rd_extra,
    input  logic                                  go,
    output logic                                  rd_en,
    output logic  [           RUN_ROW_AW-1:0]     rd_row,
    input  run_t  [            RUN_BANKS-1:0]     rd_data,
    output logic                                  valid,
    output logic                                  last,
    output logic  [  STRIDE-RUN_BANK_W-1:0]       group,
    output logic  [            RUN_BANKS-1:0][STRIDE-1:0] idx,
    output run_t  [            RUN_BANKS-1:0]     old_runs
);

  localparam int unsigned ROW_W = STRIDE - RUN_BANK_W;
  localparam int unsigned LAST_LANE = RUN_BANKS - 1;

  logic [           FANOUT-1:0]             bits_q;
  node_t                                    node_q;
  logic [           STRIDE-1:0]             count_q;
  logic [            ROW_W:0]               group_q;
  logic                                     fetch;
  logic [        RUN_BANKS-1:0][STRIDE-1:0] lane_idx;
  logic [            ROW_W-1:0]             rd_group;
  logic [       RUN_BANK_W-1:0]             rd_swap;

  logic [            LAT_W-1:0]             extra_q;
  logic [          LAT_MAX-1:0]             line_valid_q;
  logic [          LAT_MAX-1:0][ROW_W-1:0]  line_group_q;
  logic [          LAT_MAX-1:0][RUN_BANKS-1:0][STRIDE-1:0] line_idx_q;
  logic [          LAT_MAX-1:0][RUN_BANK_W-1:0] line_swap_q;
  logic                                     valid1;
  logic [            ROW_W-1:0]             group1;
  logic [        RUN_BANKS-1:0][STRIDE-1:0] idx1;
  logic [       RUN_BANK_W-1:0]             swap1;
  logic                                     valid2_q;
  logic [            ROW_W-1:0]             group2_q;
  logic [        RUN_BANKS-1:0][STRIDE-1:0] idx2_q;
  run_t [        RUN_BANKS-1:0]             row_q;
  run_t [        RUN_BANKS-1:0]             prev_row_q;
  logic [       RUN_BANK_W-1:0]             row_swap_q;
  logic [       RUN_BANK_W-1:0]             prev_swap_q;

  assign fetch = go && !group_q[ROW_W];

  // Count the run starts up to each entry of the row
  // Bit 0 of a dense bitmap never advances the run index, so it is cleared on load.
  always_comb begin
    logic [STRIDE-1:0] running;
    running = count_q;
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      running = running + STRIDE'(bits_q[lane]);
      lane_idx[lane] = running;
    end
  end

  // Read the row that holds the last run of the group
  // A tail block of fewer than RUN_BANKS words starts inside a row, so the
  // bank swap of each row read travels with its data.
  assign rd_group = lane_idx[LAST_LANE][STRIDE-1:RUN_BANK_W];
  assign rd_en    = fetch;
  assign rd_row   = dense_run_row(node_q, rd_group);
  assign rd_swap  = dense_run_swap(node_q, rd_group);

  // Step through the groups
  always_ff @(posedge clk) begin
    if (rst) begin
      group_q <= '0;
    end else if (load) begin
      group_q <= '0;
    end else if (fetch) begin
      group_q <= group_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bits_q <= dense_bitmap(node) & ~FANOUT'(1);
      node_q <= node;
      extra_q <= rd_extra;
      count_q <= '0;
    end else if (fetch) begin
      bits_q  <= bits_q >> RUN_BANKS;
      count_q <= lane_idx[LAST_LANE];
    end
  end

  // Delay each fetch until its row arrives
  // The read latency of the level is taken on load, and the tap of the delay
  // line marks the cycle in which each row arrives.
  always_ff @(posedge clk) begin
    if (rst) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q[0] <= fetch;
      for (int stage = 1; stage < LAT_MAX; stage++) begin
        line_valid_q[stage] <= line_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    line_group_q[0] <= group_q[ROW_W-1:0];
    line_idx_q[0]   <= lane_idx;
    line_swap_q[0]  <= rd_swap;
    for (int stage = 1; stage < LAT_MAX; stage++) begin
      line_group_q[stage] <= line_group_q[stage-1];
      line_idx_q[stage]   <= line_idx_q[stage-1];
      line_swap_q[stage]  <= line_swap_q[stage-1];
    end
  end

  always_comb begin
    valid1 = 1'b0;
    group1 = '0;
    idx1   = '0;
    swap1  = '0;
    for (int stage = 0; stage < LAT_MAX; stage++) begin
      if (extra_q == LAT_W'(stage)) begin
        valid1 = line_valid_q[stage];
        group1 = line_group_q[stage];
        idx1   = line_idx_q[stage];
        swap1  = line_swap_q[stage];
      end
    end
  end

  // Hold the row just read and the one before it
  // Eight entries span at most eight runs, so every run of a group lies in
  // the row read for it or in the row read for the group before.
  always_ff @(posedge clk) begin
    if (rst) begin
      valid2_q <= 1'b0;
      valid <= 1'b0;
    end else begin
      valid2_q <= valid1;
      valid <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    group2_q <= group1;
    idx2_q <= idx1;
    if (valid1) begin
      row_q <= rd_data;
      prev_row_q <= row_q;
      row_swap_q <= swap1;
      prev_swap_q <= row_swap_q;
    end
  end

  // Pick each old run from its row
  always_ff @(posedge clk) begin
    group <= group2_q;
    last  <= (group2_q == '1);
    idx   <= idx2_q;
    for (int lane = 0; lane < RUN_BANKS; lane++) begin
      logic [RUN_BANK_W-1:0] bank;
      bank = idx2_q[lane][RUN_BANK_W-1:0];
      if ((idx2_q[lane] >> RUN_BANK_W) == (idx2_q[LAST_LANE] >> RUN_BANK_W)) begin
        old_runs[lane] <= row_q[bank^row_swap_q];
      end else begin
        old_runs[lane] <= prev_row_q[bank^prev_swap_q];
      end
    end
  end

endmodule
