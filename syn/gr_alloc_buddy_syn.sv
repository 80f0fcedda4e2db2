// Deepest run pool allocator

module gr_alloc_buddy_syn
  import gr_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
    output logic               init_done,
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ORDER_W-1:0] alloc_order,
    input  logic               alloc_reserve,
    output logic               done,
    output logic               done_ok,
    output logic [ RUN_AW-1:0] done_base,
    input  logic               free_valid,
    output logic               free_ready,
    input  logic [ RUN_AW-1:0] free_base,
    input  logic [ORDER_W-1:0] free_order,
    output logic [   RUN_AW:0] used,
    output logic [   RUN_AW:0] reserve_words,
    output logic               busy
);

  // Find the deepest level
  function automatic int unsigned deepest_run_pool();
    int unsigned depth;
    depth = 0;
    for (int level = 0; level < LEVELS; level++) begin
      if (RUN_DEPTH[level] > depth) begin
        depth = RUN_DEPTH[level];
      end
    end
    return depth;
  endfunction

  localparam int unsigned DEPTH = deepest_run_pool();
  localparam int unsigned RESERVE_ORDER = $clog2(SPARSE_RUNS + 1);

  gr_alloc_buddy #(
      .DEPTH        (DEPTH),
      .MAX_ORDER    (MAX_ORDER),
      .RESERVE_ORDER(RESERVE_ORDER),
      .ADDR_W       (RUN_AW),
      .ORDER_W      (ORDER_W)
  ) u_buddy (
      .clk          (clk),
      .rst          (rst),
      .init_done    (init_done),
      .alloc_valid  (alloc_valid),
      .alloc_ready  (alloc_ready),
      .alloc_order  (alloc_order),
      .alloc_reserve(alloc_reserve),
      .done         (done),
      .done_ok      (done_ok),
      .done_base    (done_base),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_base    (free_base),
      .free_order   (free_order),
      .used         (used),
      .reserve_words(reserve_words),
      .busy         (busy)
  );

endmodule
