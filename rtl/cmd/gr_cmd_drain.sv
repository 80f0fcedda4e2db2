// Completion drain delay queue

module gr_cmd_drain
  import gr_pkg::*;
#(
    parameter int unsigned DEPTH      = 8,
    parameter int unsigned TIME_W     = 16,
    parameter bit          DRAIN_WAIT = 1'b1,
    parameter int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst,
    input logic              enable,
    input logic [TIME_W-1:0] now,

    // Completions from the engine
    input  logic cpl_valid,
    output logic cpl_ready,
    input  cpl_t cpl_data,

    // Completions that have waited out the drain time
    output logic out_valid,
    input  logic out_ready,
    output cpl_t out_data,

    // Occupancy, for the bound checker
    output logic [COUNT_W-1:0] count
);

  typedef struct packed {
    logic              skip;
    logic [TIME_W-1:0] stamp;
    cpl_t              cpl;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  logic                waiting;
  logic   [TIME_W-1:0] first_seen;
  logic   [TIME_W-1:0] stamp;
  entry_t              entry_in;
  entry_t              entry_out;
  logic                queue_ready;
  logic                queue_valid;
  logic                due;
  logic   [TIME_W-1:0] age;

  // Stamp the cycle in which the engine first presented the completion
  assign stamp = waiting ? first_seen : now;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= 1'b0;
    end else begin
      waiting <= cpl_valid && !cpl_ready;
    end
  end

  always_ff @(posedge clk) begin
    first_seen <= stamp;
  end

  // Error completions wrote nothing, so they need no wait
  assign entry_in.skip = (cpl_data.code != ERR_NONE);
  assign entry_in.stamp = stamp;
  assign entry_in.cpl = cpl_data;
  assign cpl_ready = queue_ready && enable;

  gr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (cpl_valid && enable),
      .in_ready (queue_ready),
      .in_data  (entry_in),
      .out_valid(queue_valid),
      .out_ready(out_ready && due),
      .out_data (entry_out),
      .count    (count)
  );

  // Release the head once its age reaches the drain time. The stamp wraps,
  // and a wrapped age only lengthens the wait, so release is never early.
  assign age = now - entry_out.stamp;
  assign due = !DRAIN_WAIT || entry_out.skip || (age >= TIME_W'(DRAIN_CYCLES));
  assign out_valid = queue_valid && due;
  assign out_data = entry_out.cpl;

endmodule
