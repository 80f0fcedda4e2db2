// RAM wrapper trees against a flat array

module tb_gr_ram_tree;

  import gr_ram_pkg::*;

  // Case slots
  // Each two-port shape runs with one read copy and with one per cluster,
  // each at its natural latencies and at a larger pair.
  localparam int unsigned VARIANTS = 4;
  localparam int unsigned NARROW = 0;
  localparam int unsigned WIDE = NARROW + VARIANTS;
  localparam int unsigned PAIR = WIDE + VARIANTS;
  localparam int unsigned SINGLE = PAIR + VARIANTS;
  localparam int unsigned SINGLE_WIDE = SINGLE + 2;
  localparam int unsigned CASES = SINGLE_WIDE + 2;
  localparam int unsigned WATCHDOG = 60000;

  logic             clk;
  logic             rst;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               checks[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar variant = 0; variant < VARIANTS; variant++) begin : g_two_port
    // One tile column, four groups in two clusters
    tb_ram_tree_case #(
        .NAME       ("narrow"),
        .KIND       ("1r1w"),
        .WIDTH      (40),
        .DEPTH      (512),
        .READ_COPIES((variant >= 2) ? ram_1r1w_clusters(40, 512) : 1),
        .LARGER     (variant % 2 == 1)
    ) u_narrow (
        .clk   (clk),
        .rst   (rst),
        .done  (done[NARROW+variant]),
        .errors(errors[NARROW+variant]),
        .checks(checks[NARROW+variant])
    );

    // Two tile columns, five groups in three clusters, a short last row
    tb_ram_tree_case #(
        .NAME       ("wide"),
        .KIND       ("1r1w"),
        .WIDTH      (70),
        .DEPTH      (600),
        .READ_COPIES((variant >= 2) ? ram_1r1w_clusters(70, 600) : 1),
        .LARGER     (variant % 2 == 1)
    ) u_wide (
        .clk   (clk),
        .rst   (rst),
        .done  (done[WIDE+variant]),
        .errors(errors[WIDE+variant]),
        .checks(checks[WIDE+variant])
    );

    // Two banks in one tile column, four groups in two clusters
    tb_ram_tree_case #(
        .NAME       ("pair"),
        .KIND       ("pack"),
        .WIDTH      (26),
        .DEPTH      (400),
        .BANKS      (2),
        .READ_COPIES((variant >= 2) ? ram_pack_clusters(26, 400, 2) : 1),
        .LARGER     (variant % 2 == 1)
    ) u_pair (
        .clk   (clk),
        .rst   (rst),
        .done  (done[PAIR+variant]),
        .errors(errors[PAIR+variant]),
        .checks(checks[PAIR+variant])
    );
  end

  for (genvar variant = 0; variant < 2; variant++) begin : g_single_port
    // One tile column, four groups in two clusters
    tb_ram_tree_case #(
        .NAME  ("narrow"),
        .KIND  ("sp"),
        .WIDTH (39),
        .DEPTH (8192),
        .LARGER(variant == 1)
    ) u_single (
        .clk   (clk),
        .rst   (rst),
        .done  (done[SINGLE+variant]),
        .errors(errors[SINGLE+variant]),
        .checks(checks[SINGLE+variant])
    );

    // Two tile columns, three groups in two clusters, a short last row
    tb_ram_tree_case #(
        .NAME  ("wide"),
        .KIND  ("sp"),
        .WIDTH (50),
        .DEPTH (5000),
        .LARGER(variant == 1)
    ) u_single_wide (
        .clk   (clk),
        .rst   (rst),
        .done  (done[SINGLE_WIDE+variant]),
        .errors(errors[SINGLE_WIDE+variant]),
        .checks(checks[SINGLE_WIDE+variant])
    );
  end

  // Stop a case that never finishes
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("tb_ram_tree: watchdog after %0d cycles, %0d of %0d cases done", WATCHDOG, $countones(done), CASES);
    $fatal(1, "tb_ram_tree: watchdog");
  end

  initial begin
    int total_checks;
    int total_errors;

`ifdef GR_ASAP7_MACROS
    $display("tb_ram_tree: %0d cases with tile models, %0d tiles a group, %0d groups a cluster", CASES,
             RAM_GROUP_TILES, RAM_CLUSTER_GROUPS);
`else
    $display("tb_ram_tree: %0d cases with flop arrays, %0d tiles a group, %0d groups a cluster", CASES,
             RAM_GROUP_TILES, RAM_CLUSTER_GROUPS);
`endif
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    wait (&done);

    // Sum the cases, failing any case that checked nothing
    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < CASES; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
      if (checks[index] == 0) begin
        $display("tb_ram_tree: case %0d made no check", index);
        total_errors++;
      end
    end

    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    if (total_errors != 0) $fatal(1, "tb_ram_tree: %0d mismatches", total_errors);
    $finish;
  end

endmodule
