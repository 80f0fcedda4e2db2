// RAM wrapper testbench

module tb_gr_ram;

  // Latency pairs of the sweeps
  // The pair (3, 5) leaves two stages after the tile tree. The last three
  // read before the write lands, which the single-port wrapper cannot.
  localparam int unsigned COMBOS = 13;
  localparam int unsigned SP_COMBOS = 10;
  localparam int unsigned COMBO_WR[COMBOS] = '{1, 1, 1, 2, 2, 2, 3, 3, 3, 2, 3, 4, 4};
  localparam int unsigned COMBO_RD[COMBOS] = '{1, 2, 3, 2, 3, 4, 3, 4, 5, 5, 2, 2, 3};

  // Read copies of the deep shapes, one per cluster
  localparam int unsigned DEEP_COPIES = gr_ram_pkg::ram_1r1w_clusters(140, 3000);
  localparam int unsigned TRIPLE_COPIES = gr_ram_pkg::ram_pack_clusters(26, 2500, 3);

  // Case slots
  localparam int unsigned SMALL = 0;
  localparam int unsigned DEEP = 4;
  localparam int unsigned TRIPLE = DEEP + COMBOS;
  localparam int unsigned DEEP_SP = TRIPLE + COMBOS;
  localparam int unsigned NARROW = DEEP_SP + SP_COMBOS;
  localparam int unsigned PAIR = NARROW + 2;
  localparam int unsigned QUAD = PAIR + 3;
  localparam int unsigned FIVE = QUAD + 2;
  localparam int unsigned COPIES = FIVE + 1;
  localparam int unsigned CASES = COPIES + 4;

  logic             clk;
  logic             rst;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               checks[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Shallow shapes at their own latency, one tile row group or flops
  tb_ram_pack_case #(
      .NAME ("packed"),
      .WIDTH(26),
      .DEPTH(300),
      .BANKS(3)
  ) u_packed (
      .clk   (clk),
      .rst   (rst),
      .done  (done[SMALL]),
      .errors(errors[SMALL]),
      .checks(checks[SMALL])
  );

  tb_ram_pack_case #(
      .NAME ("quad"),
      .WIDTH(16),
      .DEPTH(300),
      .BANKS(4)
  ) u_quad (
      .clk   (clk),
      .rst   (rst),
      .done  (done[SMALL+1]),
      .errors(errors[SMALL+1]),
      .checks(checks[SMALL+1])
  );

  tb_ram_1r1w_case #(
      .NAME ("wide"),
      .WIDTH(70),
      .DEPTH(300)
  ) u_wide (
      .clk   (clk),
      .rst   (rst),
      .done  (done[SMALL+2]),
      .errors(errors[SMALL+2]),
      .checks(checks[SMALL+2])
  );

  tb_ram_sp_case #(
      .NAME ("single-port"),
      .WIDTH(50),
      .DEPTH(2500)
  ) u_single (
      .clk   (clk),
      .rst   (rst),
      .done  (done[SMALL+3]),
      .errors(errors[SMALL+3]),
      .checks(checks[SMALL+3])
  );

  // Deep shapes at every latency pair
  // In the macro mapping these have three, two and two groups, and the
  // group sizes (10, 16 and 5 tile rows) are not powers of two or leave a
  // short last group.
  for (genvar combo = 0; combo < COMBOS; combo++) begin : g_sweep
    tb_ram_1r1w_case #(
        .NAME  ("deep"),
        .WIDTH (140),
        .DEPTH (3000),
        .WR_LAT(COMBO_WR[combo]),
        .RD_LAT(COMBO_RD[combo])
    ) u_deep (
        .clk   (clk),
        .rst   (rst),
        .done  (done[DEEP+combo]),
        .errors(errors[DEEP+combo]),
        .checks(checks[DEEP+combo])
    );

    tb_ram_pack_case #(
        .NAME  ("triple"),
        .WIDTH (26),
        .DEPTH (2500),
        .BANKS (3),
        .WR_LAT(COMBO_WR[combo]),
        .RD_LAT(COMBO_RD[combo])
    ) u_triple (
        .clk   (clk),
        .rst   (rst),
        .done  (done[TRIPLE+combo]),
        .errors(errors[TRIPLE+combo]),
        .checks(checks[TRIPLE+combo])
    );
  end

  for (genvar combo = 0; combo < SP_COMBOS; combo++) begin : g_sp_sweep
    tb_ram_sp_case #(
        .NAME  ("deep single-port"),
        .WIDTH (200),
        .DEPTH (14000),
        .WR_LAT(COMBO_WR[combo]),
        .RD_LAT(COMBO_RD[combo])
    ) u_deep_sp (
        .clk   (clk),
        .rst   (rst),
        .done  (done[DEEP_SP+combo]),
        .errors(errors[DEEP_SP+combo]),
        .checks(checks[DEEP_SP+combo])
    );
  end

  // Deep shapes at their own latency and with a register in the tree
  // One tile column gives groups of 32 rows: three full groups for the
  // narrow words, a full and a short group for the packed banks.
  tb_ram_1r1w_case #(
      .NAME ("narrow"),
      .WIDTH(40),
      .DEPTH(12288)
  ) u_narrow (
      .clk   (clk),
      .rst   (rst),
      .done  (done[NARROW]),
      .errors(errors[NARROW]),
      .checks(checks[NARROW])
  );

  tb_ram_1r1w_case #(
      .NAME  ("narrow"),
      .WIDTH (40),
      .DEPTH (12288),
      .WR_LAT(2),
      .RD_LAT(3)
  ) u_narrow_reg (
      .clk   (clk),
      .rst   (rst),
      .done  (done[NARROW+1]),
      .errors(errors[NARROW+1]),
      .checks(checks[NARROW+1])
  );

  tb_ram_pack_case #(
      .NAME ("pair"),
      .WIDTH(26),
      .DEPTH(4500),
      .BANKS(2)
  ) u_pair (
      .clk   (clk),
      .rst   (rst),
      .done  (done[PAIR]),
      .errors(errors[PAIR]),
      .checks(checks[PAIR])
  );

  tb_ram_pack_case #(
      .NAME  ("pair"),
      .WIDTH (26),
      .DEPTH (4500),
      .BANKS (2),
      .WR_LAT(2),
      .RD_LAT(3)
  ) u_pair_reg (
      .clk   (clk),
      .rst   (rst),
      .done  (done[PAIR+1]),
      .errors(errors[PAIR+1]),
      .checks(checks[PAIR+1])
  );

  tb_ram_pack_case #(
      .NAME  ("pair"),
      .WIDTH (26),
      .DEPTH (4500),
      .BANKS (2),
      .WR_LAT(3),
      .RD_LAT(4)
  ) u_pair_stage (
      .clk   (clk),
      .rst   (rst),
      .done  (done[PAIR+2]),
      .errors(errors[PAIR+2]),
      .checks(checks[PAIR+2])
  );

  tb_ram_pack_case #(
      .NAME ("deep quad"),
      .WIDTH(16),
      .DEPTH(4500),
      .BANKS(4)
  ) u_deep_quad (
      .clk   (clk),
      .rst   (rst),
      .done  (done[QUAD]),
      .errors(errors[QUAD]),
      .checks(checks[QUAD])
  );

  tb_ram_pack_case #(
      .NAME  ("deep quad"),
      .WIDTH (16),
      .DEPTH (4500),
      .BANKS (4),
      .WR_LAT(2),
      .RD_LAT(3)
  ) u_deep_quad_reg (
      .clk   (clk),
      .rst   (rst),
      .done  (done[QUAD+1]),
      .errors(errors[QUAD+1]),
      .checks(checks[QUAD+1])
  );

  // Packed banks with a middle group
  // Three tile columns give groups of 10 rows, so the middle group starts
  // at row 10, and the last column holds one bank beside an unused slot.
  tb_ram_pack_case #(
      .NAME ("five"),
      .WIDTH(26),
      .DEPTH(3000),
      .BANKS(5)
  ) u_five (
      .clk   (clk),
      .rst   (rst),
      .done  (done[FIVE]),
      .errors(errors[FIVE]),
      .checks(checks[FIVE])
  );

  // Deep shapes read as one copy per cluster
  // With one cluster these match the single-copy cases. Shrunken clusters
  // (GR_RAM_CLUSTER_GROUPS) give each copy its own groups.
  tb_ram_1r1w_case #(
      .NAME       ("deep copies"),
      .WIDTH      (140),
      .DEPTH      (3000),
      .READ_COPIES(DEEP_COPIES)
  ) u_deep_copies (
      .clk   (clk),
      .rst   (rst),
      .done  (done[COPIES]),
      .errors(errors[COPIES]),
      .checks(checks[COPIES])
  );

  tb_ram_1r1w_case #(
      .NAME       ("deep copies"),
      .WIDTH      (140),
      .DEPTH      (3000),
      .WR_LAT     (4),
      .READ_COPIES(DEEP_COPIES),
      .RD_LAT     (5)
  ) u_deep_copies_reg (
      .clk   (clk),
      .rst   (rst),
      .done  (done[COPIES+1]),
      .errors(errors[COPIES+1]),
      .checks(checks[COPIES+1])
  );

  tb_ram_pack_case #(
      .NAME       ("triple copies"),
      .WIDTH      (26),
      .DEPTH      (2500),
      .BANKS      (3),
      .READ_COPIES(TRIPLE_COPIES)
  ) u_triple_copies (
      .clk   (clk),
      .rst   (rst),
      .done  (done[COPIES+2]),
      .errors(errors[COPIES+2]),
      .checks(checks[COPIES+2])
  );

  tb_ram_pack_case #(
      .NAME       ("triple copies"),
      .WIDTH      (26),
      .DEPTH      (2500),
      .BANKS      (3),
      .WR_LAT     (3),
      .READ_COPIES(TRIPLE_COPIES),
      .RD_LAT     (3)
  ) u_triple_copies_late (
      .clk   (clk),
      .rst   (rst),
      .done  (done[COPIES+3]),
      .errors(errors[COPIES+3]),
      .checks(checks[COPIES+3])
  );

  initial begin
    int total_checks;
    int total_errors;

    // Reset the stage registers
`ifdef GR_ASAP7_MACROS
    $display("tb_gr_ram: %0d cases with tile models", CASES);
`else
    $display("tb_gr_ram: %0d cases with flop arrays", CASES);
`endif
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Wait for every case
    wait (&done);

    // Sum the cases, failing any case that checked nothing
    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < CASES; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
      if (checks[index] == 0) begin
        $display("tb_gr_ram: case %0d made no check", index);
        total_errors++;
      end
    end

    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    if (total_errors != 0) $fatal(1, "tb_gr_ram: %0d mismatches", total_errors);
    $finish;
  end

endmodule
