// Segment fetch of a sparse or empty node

module gr_build_fetch
  import gr_pkg::*;
(
    input  node_t              node,
    input  logic               fill_only,
    input  logic  [STRIDE-1:0] entry_in,
    input  logic  [STRIDE-1:0] idx,
    input  logic               mode_range,
    input  logic               mode_path,
    input  logic  [STRIDE-1:0] range_low,
    input  logic  [  STRIDE:0] range_high,
    input  logic  [STRIDE-1:0] path_entry,
    output logic  [STRIDE-1:0] idx_next,
    output logic  [  STRIDE:0] seg_end
);

  localparam int unsigned CNT_W = STRIDE + 1;

  logic [CNT_W-1:0] run_end;
  logic [CNT_W-1:0] region_end;

  // Advance the run index at a run start
  always_comb begin
    logic [STRIDE-1:0] entry;
    entry = entry_in;
    idx_next = '0;
    if (fill_only || (entry == '0)) begin
      idx_next = '0;
    end else if ((SPARSE_CNT_W'(idx) < sparse_last(
            node
        )) && (sparse_start(
            node, int'(idx[SPARSE_CNT_W-1:0]) + 1
        ) == entry)) begin
      idx_next = idx + 1'b1;
    end else begin
      idx_next = idx;
    end
  end

  // End the segment at the next run start or range edge
  always_comb begin
    logic [STRIDE-1:0] entry;
    entry   = entry_in;
    run_end = CNT_W'(FANOUT);
    if (!fill_only && (SPARSE_CNT_W'(idx_next) < sparse_last(node))) begin
      run_end = CNT_W'(sparse_start(node, int'(idx_next[SPARSE_CNT_W-1:0]) + 1));
    end

    region_end = CNT_W'(FANOUT);
    if (mode_range) begin
      if (entry < range_low) begin
        region_end = CNT_W'(range_low);
      end else if (CNT_W'(entry) < range_high) begin
        region_end = range_high;
      end
    end else if (mode_path) begin
      if (entry < path_entry) begin
        region_end = CNT_W'(path_entry);
      end else if (entry == path_entry) begin
        region_end = CNT_W'(path_entry) + 1'b1;
      end
    end

    seg_end = (run_end < region_end) ? run_end : region_end;
  end

endmodule
