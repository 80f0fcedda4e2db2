// Retire list and limbo

module gr_alloc_limbo
  import gr_pkg::*;
#(
    parameter int unsigned DEPTH      = 2048,
    parameter int unsigned RETIRE_MAX = 1024,
    parameter int unsigned USED_W     = 16,
    parameter int unsigned RESETS     = 1
) (
    input  logic               clk,
    input  logic [RESETS-1:0]  rst,
    input  logic               retire_valid,
    output logic               retire_ready,
    input  blk_t               retire_blk,
    input  logic               retire_hold,
    output logic               retire_full,
    input  logic               drop,
    input  logic               publish,
    input  logic [EPOCH_W-1:0] epoch,
    input  logic [EPOCH_W-1:0] next_epoch,
    input  logic [EPOCH_W-1:0] oldest,
    output logic               publish_ok,
    output logic               out_valid,
    input  logic               out_ready,
    output blk_t               out_blk,
    output logic [ USED_W-1:0] used,
    output logic               empty
);

  // The retire list is the part of the ring past the commit pointer, so a
  // publish moves it into limbo by moving that pointer.
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PTR_W = AW + 1;
  localparam int unsigned BLK_W = $bits(blk_t);
  localparam int unsigned BATCHES = EPOCHS;
  localparam int unsigned BATCH_AW = $clog2(BATCHES);

  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] commit_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] retire_count;
  logic [PTR_W-1:0] ring_count;
  logic [PTR_W-1:0] limbo_count;
  logic retire_empty;
  logic push;
  logic issue;
  logic out_valid_q;
  logic [BLK_W-1:0] ring_rdata;

  logic [BATCHES-1:0] batch_valid_q;
  logic [BATCHES-1:0][PTR_W-1:0] batch_end_q;
  logic [BATCHES-1:0][EPOCH_W-1:0] batch_tag_q;
  logic [BATCH_AW-1:0] batch_head_q;
  logic [BATCH_AW-1:0] batch_tail_q;
  logic batch_push;
  logic batch_pop;
  logic head_open;
  logic tag_conflict;

  assign retire_count = tail_q - commit_q;
  assign ring_count = tail_q - head_q;
  assign limbo_count = commit_q - head_q;
  assign retire_full = (retire_count == PTR_W'(RETIRE_MAX));
  assign retire_empty = (retire_count == '0);
  assign retire_ready = !retire_hold && !retire_full && (ring_count != PTR_W'(DEPTH));
  assign push = retire_valid && retire_ready;
  assign out_valid = out_valid_q;
  assign out_blk = blk_t'(ring_rdata);
  assign used = USED_W'(limbo_count) + USED_W'(out_valid_q);
  assign empty = (limbo_count == '0) && !out_valid_q;

  // Check the head batch against the open epochs, oldest to current
  assign head_open = ((batch_tag_q[batch_head_q] - oldest) <= (epoch - oldest));

  // Refuse a publish while limbo still holds the next epoch's tag
  always_comb begin
    tag_conflict = 1'b0;
    for (int batch = 0; batch < BATCHES; batch++) begin
      if (batch_valid_q[batch] && (batch_tag_q[batch] == next_epoch)) begin
        tag_conflict = 1'b1;
      end
    end
  end

  assign publish_ok = !tag_conflict && !batch_valid_q[batch_tail_q];
  assign batch_push = publish && !retire_empty;
  assign issue = batch_valid_q[batch_head_q] && !head_open && (!out_valid_q || out_ready);
  assign batch_pop = issue && ((head_q + 1'b1) == batch_end_q[batch_head_q]);

  gr_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(DEPTH)
  ) u_ring (
      .clk  (clk),
      .rst  (rst[0]),
      .we   (push),
      .waddr(tail_q[AW-1:0]),
      .wdata(retire_blk),
      .re   (issue),
      .raddr(head_q[AW-1:0]),
      .rdata(ring_rdata)
  );

  // Move the write pointers
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      tail_q <= '0;
      commit_q <= '0;
    end else begin
      if (drop) begin
        tail_q <= commit_q;
      end else if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (publish) begin
        commit_q <= tail_q;
      end
    end
  end

  // Move the read side
  always_ff @(posedge clk) begin
    if (rst[1%RESETS]) begin
      head_q <= '0;
      out_valid_q <= 1'b0;
    end else if (issue) begin
      head_q <= head_q + 1'b1;
      out_valid_q <= 1'b1;
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // Record one batch per publish with its end and the epoch it closed
  always_ff @(posedge clk) begin
    if (rst[1%RESETS]) begin
      batch_valid_q <= '0;
      batch_head_q  <= '0;
      batch_tail_q  <= '0;
    end else begin
      if (batch_push) begin
        batch_valid_q[batch_tail_q] <= 1'b1;
        batch_tail_q <= batch_tail_q + 1'b1;
      end
      if (batch_pop) begin
        batch_valid_q[batch_head_q] <= 1'b0;
        batch_head_q <= batch_head_q + 1'b1;
      end
    end
  end

  // Keep each batch's end and epoch
  always_ff @(posedge clk) begin
    if (batch_push) begin
      batch_end_q[batch_tail_q] <= tail_q;
      batch_tag_q[batch_tail_q] <= epoch;
    end
  end

endmodule
