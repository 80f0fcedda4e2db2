// Epoch register and in-flight counters

module gr_alloc_epoch
  import gr_pkg::*;
#(
    parameter int unsigned CNT_W = 8,
    parameter int unsigned RESETS = 1
) (
    input  logic                            clk,
    input  logic [           RESETS-1:0]    rst,
    input  logic [  LANES-1:0]              admit,
    input  logic [  LANES-1:0]              release_valid,
    input  logic [  LANES-1:0][EPOCH_W-1:0] release_epoch,
    input  logic                            advance,
    output logic [EPOCH_W-1:0]              epoch,
    output logic [EPOCH_W-1:0]              next_epoch,
    output logic [EPOCH_W-1:0]              oldest,
    output logic                            next_empty,
    output logic [ EPOCHS-1:0][  CNT_W-1:0] inflight
);

  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] oldest_q;
  logic [EPOCHS-1:0][CNT_W-1:0] count_q;
  logic [$clog2(LANES+1)-1:0] admits;

  assign epoch = epoch_q;
  assign next_epoch = epoch_q + 1'b1;
  assign oldest = oldest_q;
  assign inflight = count_q;

  // The next epoch can be entered once it is empty and is not the oldest
  // open epoch, so the open epochs never wrap onto each other.
  assign next_empty = (count_q[next_epoch] == '0) && (next_epoch != oldest_q);

  // Count admits of this cycle
  always_comb begin
    admits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      admits = admits + $bits(admits)'(admit[lane]);
    end
  end

  // Update every epoch counter
  // The lower and upper half of the counters take a reset copy each.
  always_ff @(posedge clk) begin
    for (int tag = 0; tag < EPOCHS; tag++) begin
      logic [CNT_W-1:0] count;
      count = count_q[tag];
      if (epoch_q == EPOCH_W'(tag)) begin
        count = count + CNT_W'(admits);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (release_valid[lane] && (release_epoch[lane] == EPOCH_W'(tag))) begin
          count = count - 1'b1;
        end
      end
      count_q[tag] <= rst[(2 * tag / EPOCHS) % RESETS] ? '0 : count;
    end
  end

  // Advance the epoch on a grant and the oldest open epoch as epochs drain
  always_ff @(posedge clk) begin
    if (rst[2%RESETS]) begin
      epoch_q  <= '0;
      oldest_q <= '0;
    end else begin
      if (advance) begin
        epoch_q <= next_epoch;
      end
      if ((oldest_q != epoch_q) && (count_q[oldest_q] == '0)) begin
        oldest_q <= oldest_q + 1'b1;
      end
    end
  end

endmodule
