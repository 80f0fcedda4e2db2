// Registered reset tree

module gr_reset_tree #(
    parameter int unsigned LEAVES = 1,
    parameter int unsigned STAGES = 4,
    parameter int unsigned FANOUT = 32
) (
    input  logic              clk,
    input  logic              rst,
    output logic [LEAVES-1:0] leaf_rst,
    output logic              port_open
);

  // Count the copies of a stage back from the leaves
  function automatic int unsigned stage_copies(input int unsigned stage);
    int unsigned copies = LEAVES;
    for (int unsigned later = STAGES - 1; later > stage; later--) begin
      copies = (copies + FANOUT - 1) / FANOUT;
    end
    return copies;
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned COPIES = stage_copies(stage);

    // Keep the copies apart, because each drives its own loads and merging
    // them would rebuild the high fan-out net that the tree removes. Yosys
    // merges equal registers unless the process itself carries the keep.
    (* keep *) logic [COPIES-1:0] copy_q;

    if (stage == 0) begin : g_root
      (* keep *) always_ff @(posedge clk) begin
        copy_q <= {COPIES{rst}};
      end
    end else begin : g_branch
      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        (* keep *) always_ff @(posedge clk) begin
          copy_q[copy] <= g_stage[stage-1].copy_q[copy/FANOUT];
        end
      end
    end
  end

  assign leaf_rst = g_stage[STAGES-1].copy_q;

  // Open the ports once the leaves have left reset
  // The flag is low after any cycle in which rst or a stage before the leaves
  // was high, so it rises in the cycle in which the leaves fall. The rst
  // port closes the ports at once, because the leaves follow it only
  // STAGES cycles later.
  logic [STAGES-1:0] stage_held;
  logic              open_q;

  assign stage_held[0] = rst;
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_held
    assign stage_held[stage] = g_stage[stage-1].copy_q[0];
  end

  always_ff @(posedge clk) begin
    open_q <= !(|stage_held);
  end

  assign port_open = open_q && !rst;

endmodule
