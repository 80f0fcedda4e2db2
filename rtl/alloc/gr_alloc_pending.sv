// Pending allocation list

module gr_alloc_pending
  import gr_pkg::*;
#(
    parameter int unsigned DEPTH = 1024
) (
    input  logic clk,
    input  logic rst,
    input  logic record,
    input  blk_t record_blk,
    input  logic clear,
    output logic full,
    input  logic walk,
    output logic walk_done,
    output logic out_valid,
    input  logic out_ready,
    output blk_t out_blk
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CNT_W = AW + 1;
  localparam int unsigned BLK_W = $bits(blk_t);

  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] read_q;
  logic             walking_q;
  logic             out_valid_q;
  logic             issue;
  logic [BLK_W-1:0] list_rdata;

  assign full = (count_q == CNT_W'(DEPTH));
  assign issue = walking_q && (read_q != count_q) && (!out_valid_q || out_ready);
  assign walk_done = walking_q && (read_q == count_q) && !out_valid_q;
  assign out_valid = out_valid_q;
  assign out_blk = blk_t'(list_rdata);

  gr_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(DEPTH)
  ) u_list (
      .clk  (clk),
      .rst  (rst),
      .we   (record && !full),
      .waddr(count_q[AW-1:0]),
      .wdata(record_blk),
      .re   (issue),
      .raddr(read_q[AW-1:0]),
      .rdata(list_rdata)
  );

  // Append allocations, then replay them once on an abort
  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= '0;
      read_q <= '0;
      walking_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (clear) begin
        count_q   <= '0;
        walking_q <= 1'b0;
      end else if (record && !full) begin
        count_q <= count_q + 1'b1;
      end
      if (walk && !walking_q) begin
        walking_q <= 1'b1;
        read_q <= '0;
      end
      if (issue) begin
        read_q <= read_q + 1'b1;
        out_valid_q <= 1'b1;
      end else if (out_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

endmodule
