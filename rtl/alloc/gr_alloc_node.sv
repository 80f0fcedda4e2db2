// Node free list

module gr_alloc_node
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned DEPTH    = 4096,
    parameter int unsigned RESERVE  = 4,
    parameter int unsigned INDEX_W  = 18,
    parameter int unsigned AW       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned WR_LAT   = ram_1r1w_lat(AW, DEPTH),
    parameter int unsigned RD_LAT   = WR_LAT,
    parameter int unsigned PREFETCH = RD_LAT + 1,
    parameter int unsigned RESETS   = 1
) (
    input  logic               clk,
    input  logic [RESETS-1:0]  rst,
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic               alloc_reserve,
    output logic               done,
    output logic               done_ok,
    output logic [INDEX_W-1:0] done_index,
    input  logic               free_valid,
    output logic               free_ready,
    input  logic [     AW-1:0] free_index,
    output logic [  INDEX_W:0] used,
    output logic [  INDEX_W:0] reserve_held,
    output logic               busy
);

  localparam int unsigned CNT_W = AW + 1;
  localparam int unsigned SLOT_W = $clog2(PREFETCH + 1);
  localparam int unsigned HEAD_W = (PREFETCH > 1) ? $clog2(PREFETCH) : 1;

  // Stop the build where a refill could overtake a push
  // A refill can read the word pushed in the cycle before, so the read must
  // not reach the array ahead of the write.
  if (RD_LAT < WR_LAT) begin : g_bad_latency
    $error("free list read latency %0d is below its write latency %0d", RD_LAT, WR_LAT);
  end

  logic [   CNT_W-1:0]         mark_q;
  logic [   CNT_W-1:0]         stored_q;
  logic [  SLOT_W-1:0]         held_q;
  logic [  SLOT_W-1:0]         inflight_q;
  logic [PREFETCH-1:0][AW-1:0] head_q;
  logic [  RD_LAT-1:0]         refill_pipe_q;
  logic [   CNT_W-1:0]         free_count;
  logic [  SLOT_W-1:0]         claimed;
  logic [  SLOT_W-1:0]         kept;
  logic [  SLOT_W-1:0]         push_slot;
  logic                        list_empty;
  logic                        permitted;
  logic                        take;
  logic                        take_head;
  logic                        take_mark;
  logic                        push;
  logic                        push_head;
  logic                        push_stack;
  logic                        refill;
  logic                        refill_arrive;
  logic [      AW-1:0]         push_addr;
  logic [      AW-1:0]         stack_rdata;

  // Count the free nodes
  // A node is free when it lies above the high-water mark, sits in the
  // stack RAM, is on its way back from the RAM or is held in a head register.
  assign free_count = CNT_W'(DEPTH) - mark_q + stored_q + CNT_W'(held_q) + CNT_W'(inflight_q);
  assign claimed = held_q + inflight_q;
  assign list_empty = (stored_q == '0) && (claimed == '0);
  assign permitted = (free_count > CNT_W'(RESERVE)) || (alloc_reserve && (free_count != '0));
  assign used = (INDEX_W + 1)'(CNT_W'(DEPTH) - free_count);
  assign reserve_held = (free_count < CNT_W'(RESERVE)) ? (INDEX_W + 1)'(free_count) :
      (INDEX_W + 1)'(RESERVE);
  assign busy = (inflight_q != '0);

  // Grant from the head registers, or above the mark once the list is empty
  // A request that finds the head registers empty while the list still
  // holds nodes waits for the refill. With PREFETCH sized for the request
  // rate this never happens.
  assign alloc_ready = (held_q != '0) || list_empty || !permitted;
  assign take = alloc_valid && alloc_ready;
  assign take_head = take && permitted && (held_q != '0);
  assign take_mark = take && permitted && list_empty && (mark_q != CNT_W'(DEPTH));

  // Refill the head registers from the top of the stack
  // The refill depends on registers only, so that no path from the free
  // port reaches the read enable of the tile tree.
  assign refill = (stored_q != '0) && (claimed < SLOT_W'(PREFETCH));
  assign refill_arrive = refill_pipe_q[RD_LAT-1];

  // Keep returned nodes in the head registers while they have room
  // A node written to the stack in the cycle of a refill takes the place
  // of the word being read, which the read still returns as old data.
  assign free_ready = !alloc_valid && (free_count != CNT_W'(DEPTH));
  assign push = free_valid && free_ready;
  assign push_head = push && (claimed + SLOT_W'(refill) < SLOT_W'(PREFETCH));
  assign push_stack = push && !push_head;
  assign push_addr = AW'(stored_q - CNT_W'(refill));

  gr_ram_1r1w #(
      .WIDTH (AW),
      .DEPTH (DEPTH),
      .WR_LAT(WR_LAT),
      .RD_LAT(RD_LAT)
  ) u_stack (
      .clk  (clk),
      .rst  (rst[0]),
      .we   (push_stack),
      .waddr(push_addr),
      .wdata(free_index),
      .re   (refill),
      .raddr(AW'(stored_q - 1'b1)),
      .rdata(stack_rdata)
  );

  // Track the refill reads
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      refill_pipe_q <= '0;
    end else begin
      refill_pipe_q <= RD_LAT'({refill_pipe_q, refill});
    end
  end

  // Move the mark
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      mark_q <= '0;
      inflight_q <= '0;
    end else begin
      if (take_mark) begin
        mark_q <= mark_q + 1'b1;
      end
      inflight_q <= inflight_q + SLOT_W'(refill) - SLOT_W'(refill_arrive);
    end
  end

  // Move the stack top
  always_ff @(posedge clk) begin
    if (rst[1%RESETS]) begin
      stored_q <= '0;
    end else begin
      stored_q <= stored_q + CNT_W'(push_stack) - CNT_W'(refill);
    end
  end

  // Update the head registers
  // A grant takes the last entry. A refill and a returned node then fill
  // the next free entries in that order.
  assign kept = held_q - SLOT_W'(take_head);
  assign push_slot = kept + SLOT_W'(refill_arrive);

  always_ff @(posedge clk) begin
    if (refill_arrive) begin
      head_q[HEAD_W'(kept)] <= stack_rdata;
    end
    if (push_head) begin
      head_q[HEAD_W'(push_slot)] <= free_index;
    end
  end

  always_ff @(posedge clk) begin
    if (rst[1%RESETS]) begin
      held_q <= '0;
    end else begin
      held_q <= push_slot + SLOT_W'(push_head);
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk) begin
    if (rst[2%RESETS]) begin
      done <= 1'b0;
      done_ok <= 1'b0;
      done_index <= '0;
    end else begin
      done <= take;
      if (take) begin
        done_ok <= take_head || take_mark;
        done_index <= take_head ? INDEX_W'(head_q[HEAD_W'(held_q-1'b1)]) : INDEX_W'(mark_q);
      end
    end
  end

endmodule
