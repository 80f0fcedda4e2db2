// Rule counter checker

module gr_cnt_chk
  import gr_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    // Engine port
    input logic cmd_valid,
    input logic cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag and opcode are checked.
    input cmd_t cmd_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic cpl_valid,
    input logic cpl_ready,
    input cpl_t cpl_data
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // A read completes within 8 cycles of dispatch, which leaves room in the
  // 16-cycle bound for the completion queue. The sweep fits in the
  // initialization bound.
  localparam int unsigned READ_CYCLES = 8;
  localparam int unsigned INIT_CYCLES = 6500;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst || !reset_seen);

  // Handshakes
  a_cpl_hold :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_data));
  a_cmd_opcode :
  assert property (cmd_valid |-> cmd_data.opcode == OP_CNT_READ);

  // Nothing is taken before the sweep ends, and the sweep does not restart
  a_ready_after_init :
  assert property (cmd_ready |-> init_done);
  a_init_stays :
  assert property (init_done |=> init_done);

  // Track the read in progress
  logic             busy;
  logic [      3:0] age;
  logic [TAG_W-1:0] tag;
  logic [     12:0] since_reset;

  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      busy <= 1'b0;
      age  <= '0;
    end else if (cmd_valid && cmd_ready) begin
      busy <= 1'b1;
      age  <= '0;
    end else if (cpl_valid && cpl_ready) begin
      busy <= 1'b0;
    end else if (busy && !cpl_valid && (age != '1)) begin
      age <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      tag <= cmd_data.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // One read at a time, each answered once, in time and with its own tag
  a_one_read :
  assert property (busy |-> !cmd_ready);
  a_no_spurious_cpl :
  assert property (cpl_valid |-> busy);
  a_read_time :
  assert property (busy && !cpl_valid |-> 32'(age) < READ_CYCLES - 1);
  a_cpl_fields :
  assert property (cpl_valid |->
      (cpl_data.tag == tag) && (cpl_data.opcode == OP_CNT_READ) && (cpl_data.code == ERR_NONE)
      && !cpl_data.no_change && (cpl_data.level == '0));
  a_init_time :
  assert property (!init_done |-> 32'(since_reset) < INIT_CYCLES);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_cnt gr_cnt_chk u_gr_cnt_chk (
    .clk      (clk),
    .rst      (&rst),
    .init_done(csr.cnt_init_done),
    .cmd_valid(cmd.cmd_valid),
    .cmd_ready(cmd.cmd_ready),
    .cmd_data (cmd.cmd_data),
    .cpl_valid(cmd.cpl_valid),
    .cpl_ready(cmd.cpl_ready),
    .cpl_data (cmd.cpl_data)
);
