// Node free list proof

module gr_alloc_node_harness #(
    parameter int unsigned DEPTH    = 8,
    parameter int unsigned RESERVE  = 1,
    parameter int unsigned WR_LAT   = 2,
    parameter int unsigned RD_LAT   = 3,
    parameter int unsigned PREFETCH = RD_LAT / 4 + 2,
    parameter int unsigned SPACING  = 4,
    parameter int unsigned AW       = $clog2(DEPTH)
) (
    input logic          clk,
    input logic          rst,
    input logic          alloc_valid,
    input logic          alloc_reserve,
    input logic          free_valid,
    input logic [AW-1:0] free_index
);

  localparam int unsigned CNT_W = AW + 1;
  localparam int unsigned GAP_W = $clog2(SPACING + 1);

  logic             started = 1'b0;
  logic             alloc_ready;
  logic             done;
  logic             done_ok;
  logic [   AW-1:0] done_index;
  logic             free_ready;
  logic [     AW:0] used;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     AW:0] reserve_held;
  logic             busy;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [DEPTH-1:0] taken_q;
  logic [CNT_W-1:0] count_q;
  logic [GAP_W-1:0] gap_q;
  logic             waiting_q;
  logic             expect_ok_q;
  logic             take;
  logic             grant;
  logic             push;
  logic [CNT_W-1:0] shadow_used;
  logic [CNT_W-1:0] shadow_free;
  logic             refilled_q;

  gr_alloc_node #(
      .DEPTH   (DEPTH),
      .RESERVE (RESERVE),
      .INDEX_W (AW),
      .WR_LAT  (WR_LAT),
      .RD_LAT  (RD_LAT),
      .PREFETCH(PREFETCH)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .alloc_valid  (alloc_valid),
      .alloc_ready  (alloc_ready),
      .alloc_reserve(alloc_reserve),
      .done         (done),
      .done_ok      (done_ok),
      .done_index   (done_index),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_index   (free_index),
      .used         (used),
      .reserve_held (reserve_held),
      .busy         (busy)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  assign take = alloc_valid && alloc_ready;
  assign grant = done && done_ok;
  assign push = free_valid && free_ready;

  // Count the nodes taken, including a grant answered this cycle
  assign shadow_used = count_q + CNT_W'(grant);
  assign shadow_free = CNT_W'(DEPTH) - shadow_used;

  // Follow every node, the request spacing and the expected answer
  always_ff @(posedge clk) begin
    if (rst) begin
      taken_q <= '0;
      count_q <= '0;
      gap_q <= GAP_W'(SPACING);
      waiting_q <= 1'b0;
      expect_ok_q <= 1'b0;
    end else begin
      if (grant) begin
        taken_q[done_index] <= 1'b1;
      end
      if (push) begin
        taken_q[free_index] <= 1'b0;
      end
      count_q <= count_q + CNT_W'(grant) - CNT_W'(push);
      if (take) begin
        gap_q <= '0;
        expect_ok_q <= (shadow_free > CNT_W'(RESERVE)) || (alloc_reserve && (shadow_free != '0));
      end else if (gap_q != GAP_W'(SPACING)) begin
        gap_q <= gap_q + 1'b1;
      end
      waiting_q <= alloc_valid && !alloc_ready;
    end
  end

  // Assume the request protocol of gr_alloc
  // A request is held until it is taken, the next one comes at least
  // SPACING cycles after a take, and only taken nodes are returned.
  always_comb begin
    if (started && !rst) begin
      if (waiting_q) begin
        assume (alloc_valid);
      end
      if (alloc_valid && !waiting_q) begin
        assume (gap_q >= GAP_W'(SPACING - 1));
      end
      if (free_valid) begin
        assume (taken_q[free_index]);
      end
    end
  end

  // Check every grant, return and count
  always_comb begin
    if (started && !rst) begin
      grant_was_free : assert (!grant || !taken_q[done_index]);
      answer_as_expected : assert (!done || (done_ok == expect_ok_q));
      used_exact : assert (used == (AW + 1)'(shadow_used));
      request_unstalled : assert (!alloc_valid || alloc_ready);
      return_accepted : assert (!free_valid || alloc_valid || free_ready);
    end
  end

`ifdef GR_COVER
  // Show a deep stack and a node granted after it came back through it
  always_ff @(posedge clk) begin
    if (rst) begin
      refilled_q <= 1'b0;
    end else if (u_dut.refill_arrive) begin
      refilled_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      stack_deep : cover (u_dut.stored_q >= (AW + 1)'(3));
      refill_granted : cover (refilled_q && grant);
      reserve_refused : cover (done && !done_ok);
    end
  end
`else
  assign refilled_q = 1'b0;
`endif

endmodule
