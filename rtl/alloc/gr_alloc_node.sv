// Node free list

module gr_alloc_node #(
    parameter int unsigned DEPTH   = 4096,
    parameter int unsigned RESERVE = 4,
    parameter int unsigned INDEX_W = 18,
    parameter int unsigned AW      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst,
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

  typedef enum logic [0:0] {
    ST_IDLE,
    ST_POP
  } state_e;

  state_e             state_q;
  logic   [CNT_W-1:0] mark_q;
  logic   [CNT_W-1:0] top_q;
  logic   [CNT_W-1:0] free_count;
  logic               permitted;
  logic               take;
  logic               pop;
  logic               push;
  logic   [   AW-1:0] stack_rdata;

  // Free nodes are the stack plus everything above the high-water mark
  assign free_count = CNT_W'(DEPTH) - mark_q + top_q;
  assign permitted = (free_count > CNT_W'(RESERVE)) || (alloc_reserve && (free_count != '0));
  assign alloc_ready = (state_q == ST_IDLE);
  assign take = alloc_valid && alloc_ready;
  assign pop = take && permitted && (top_q != '0);
  assign free_ready = (state_q == ST_IDLE) && !alloc_valid && (top_q != CNT_W'(DEPTH));
  assign push = free_valid && free_ready;
  assign used = (INDEX_W + 1)'(mark_q - top_q);
  assign reserve_held = (free_count < CNT_W'(RESERVE)) ? (INDEX_W + 1)'(free_count) :
      (INDEX_W + 1)'(RESERVE);
  assign busy = (state_q != ST_IDLE);

  gr_ram_1r1w #(
      .WIDTH(AW),
      .DEPTH(DEPTH),
      .WR_LAT(1),
      .RD_LAT(1)
  ) u_stack (
      .clk  (clk),
      .rst  (rst),
      .we   (push),
      .waddr(top_q[AW-1:0]),
      .wdata(free_index),
      .re   (pop),
      .raddr(AW'(top_q - 1'b1)),
      .rdata(stack_rdata)
  );

  // Serve requests from the stack first, then from the high-water mark
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= ST_IDLE;
      mark_q <= '0;
      top_q <= '0;
      done <= 1'b0;
      done_ok <= 1'b0;
      done_index <= '0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (pop) begin
            top_q   <= top_q - 1'b1;
            state_q <= ST_POP;
          end else if (take) begin
            done <= 1'b1;
            done_ok <= permitted && (mark_q != CNT_W'(DEPTH));
            done_index <= INDEX_W'(mark_q);
            if (permitted && (mark_q != CNT_W'(DEPTH))) begin
              mark_q <= mark_q + 1'b1;
            end
          end else if (push) begin
            top_q <= top_q + 1'b1;
          end
        end
        ST_POP: begin
          done <= 1'b1;
          done_ok <= 1'b1;
          done_index <= INDEX_W'(stack_rdata);
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
