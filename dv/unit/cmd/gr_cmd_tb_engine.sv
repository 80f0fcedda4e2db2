// Behavioural update engine

module gr_cmd_tb_engine
  import gr_pkg::*;
#(
    parameter error_e ERROR_CODE = ERR_POOL_FULL
) (
    input logic clk,
    input logic rst,
    gr_cmd_if.engine port
);

  // Knobs, set by the testbench
  int unsigned ready_percent = 70;
  int unsigned latency_min = 1;
  int unsigned latency_max = 30;
  int unsigned error_percent = 0;
  bit hold_completions = 1'b0;

  typedef struct {
    cpl_t   cpl;
    longint due;
  } pending_t;

  pending_t pending[$];
  longint cycle = 0;
  longint last_due = 0;
  bit presenting = 1'b0;

  // Build the completion that this engine will return
  function automatic cpl_t make_completion(input cmd_t cmd);
    cpl_t cpl;
    cpl = '0;
    cpl.tag = cmd.tag;
    cpl.opcode = cmd.opcode;
    cpl.data = {16'($urandom()), $urandom(), $urandom()};
    cpl.level = 4'($urandom_range(0, 15));
    cpl.no_change = 1'($urandom_range(0, 1));
    if ($urandom_range(0, 99) < error_percent) begin
      cpl.code = ERROR_CODE;
    end else begin
      cpl.code = ERR_NONE;
    end
    return cpl;
  endfunction

  // Accept commands and retire completions on the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      pending.delete();
      presenting <= 1'b0;
      last_due   <= 0;
    end else begin
      if (port.cmd_valid && port.cmd_ready) begin
        pending_t entry;
        longint   due;
        due = cycle + longint'($urandom_range(latency_min, latency_max));
        if (due <= last_due) begin
          due = last_due + 1;
        end
        entry.cpl = make_completion(port.cmd_data);
        entry.due = due;
        pending.push_back(entry);
        last_due <= due;
      end
      if (port.cpl_valid && port.cpl_ready) begin
        void'(pending.pop_front());
        presenting <= 1'b0;
      end else if (port.cpl_valid) begin
        presenting <= 1'b1;
      end
    end
  end

  // Drive between edges; a presented completion is held until taken
  always @(negedge clk) begin
    if (rst) begin
      port.cmd_ready <= 1'b0;
      port.cpl_valid <= 1'b0;
      port.cpl_data  <= '0;
    end else begin
      port.cmd_ready <= ($urandom_range(0, 99) < ready_percent);
      if (presenting || ((pending.size() != 0) && (pending[0].due <= cycle) && !hold_completions)) begin
        port.cpl_valid <= 1'b1;
        port.cpl_data  <= pending[0].cpl;
      end else begin
        port.cpl_valid <= 1'b0;
      end
    end
  end

endmodule
