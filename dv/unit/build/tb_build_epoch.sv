// Behavioural lookup traffic for the epoch counters

module tb_build_epoch
  import gr_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic active,
    gr_epoch_if.lkfe    intake,
    gr_epoch_if.nhop    leave
);

  typedef struct {
    logic [EPOCH_W-1:0] epoch;
    longint             due;
  } flight_t;

  flight_t flights[LANES][$];
  longint  cycle;

  // Admit and release lookups in order per lane
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int lane = 0; lane < LANES; lane++) begin
      leave.release_valid[lane] <= 1'b0;
      if (rst) begin
        flights[lane].delete();
        intake.admit[lane] <= 1'b0;
      end else begin
        if (intake.admit[lane]) begin
          flights[lane].push_back('{epoch: intake.epoch, due: cycle + 20 + $urandom_range(70)});
        end
        intake.admit[lane] <= active && ($urandom_range(1) == 1);
        if (flights[lane].size() != 0 && flights[lane][0].due <= cycle) begin
          leave.release_valid[lane] <= 1'b1;
          leave.release_epoch[lane] <= flights[lane][0].epoch;
          void'(flights[lane].pop_front());
        end
      end
    end
  end

endmodule
