// FIFO and skid buffer testbench

module tb_gr_prim;

  localparam int unsigned CASES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               checks[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // FIFOs at the depths of the allocator free queue, the command beat
  // queue, the drain queues and the completion queue
  tb_prim_case #(
      .NAME ("free queue"),
      .WIDTH(25),
      .DEPTH(4)
  ) u_free (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_prim_case #(
      .NAME ("beat queue"),
      .WIDTH(gr_pkg::CMD_W + 1),
      .DEPTH(4)
  ) u_beat (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_prim_case #(
      .NAME ("drain queue"),
      .WIDTH(gr_pkg::CPL_W + 17),
      .DEPTH(8)
  ) u_drain (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_prim_case #(
      .NAME ("completion queue"),
      .WIDTH(gr_pkg::CPL_W),
      .DEPTH(16)
  ) u_completion (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // Skid buffers at the key width and a narrow width
  tb_prim_case #(
      .NAME ("key skid"),
      .SKID (1'b1),
      .WIDTH(gr_pkg::KEY_W)
  ) u_key (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  tb_prim_case #(
      .NAME ("narrow skid"),
      .SKID (1'b1),
      .WIDTH(9)
  ) u_narrow (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  // Stop a case that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_gr_prim: watchdog expired after %0d cycles, cases done %b", WATCHDOG_CYCLES, done);
    $fatal(1, "tb_gr_prim: watchdog");
  end

  initial begin
    int total_checks;
    int total_errors;

    $display("tb_gr_prim: %0d cases", CASES);
    wait (&done);

    // Sum the cases, failing any case that checked nothing
    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < CASES; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
      if (checks[index] == 0) begin
        $display("tb_gr_prim: case %0d made no check", index);
        total_errors++;
      end
    end

    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    if (total_errors != 0) $fatal(1, "tb_gr_prim: %0d mismatches", total_errors);
    $finish;
  end

endmodule
