// Run pool lane copy at full depth

module gr_run_pool_syn
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 2,
    parameter bit PACK = 1'b1
) (
    input  logic                                           clk,
    input  logic                                           rst,
    input  logic                                           run_en,
    input  logic [           $clog2(RUN_DEPTH[LEVEL])-1:0] run_addr,
    output run_t                                           run_rdata,
    input  logic [                          RUN_BANKS-1:0] bank_we,
    input  logic [$clog2(RUN_DEPTH[LEVEL])-RUN_BANK_W-1:0] run_row,
    input  run_t [                          RUN_BANKS-1:0] run_wdata
);

  localparam int unsigned RUN_ROWS = RUN_DEPTH[LEVEL] / RUN_BANKS;
  localparam int unsigned RUN_LEVEL_AW = $clog2(RUN_DEPTH[LEVEL]);
  localparam int unsigned RUN_ROW_LEVEL_AW = RUN_LEVEL_AW - RUN_BANK_W;
  localparam int unsigned RUN_PAIRS = RUN_BANKS / 2;
  localparam int unsigned RUN_LAT = RUN_RD_LAT[LEVEL];

  logic [RUN_BANKS-1:0] bank_re;
  run_t [RUN_BANKS-1:0] bank_rdata;
  // The last stage's flag has no stage after it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RUN_LAT-1:0] bank_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RUN_LAT-1:0][RUN_BANK_W-1:0] bank_q;

  // Select the bank as the pool does
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_select
    assign bank_re[bank] = run_en && (run_addr[RUN_BANK_W-1:0] == RUN_BANK_W'(bank));
  end

  // Build the banks at the pool's own latencies
  if (PACK) begin : g_pairs
    for (genvar pair = 0; pair < RUN_PAIRS; pair++) begin : g_pair
      gr_ram_1r1w_pack #(
          .WIDTH (RUN_W),
          .DEPTH (RUN_ROWS),
          .BANKS (2),
          .WR_LAT(RUN_WR_LAT[LEVEL]),
          .RD_LAT(RUN_RD_LAT[LEVEL])
      ) u_ram (
          .clk  (clk),
          .rst  (rst),
          .we   (bank_we[2*pair+:2]),
          .waddr(run_row),
          .wdata(run_wdata[2*pair+:2]),
          .re   (|bank_re[2*pair+:2]),
          .raddr(run_addr[RUN_BANK_W+:RUN_ROW_LEVEL_AW]),
          .rdata(bank_rdata[2*pair+:2])
      );
    end
  end else begin : g_banks
    for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bank
      gr_ram_1r1w #(
          .WIDTH (RUN_W),
          .DEPTH (RUN_ROWS),
          .WR_LAT(RUN_WR_LAT[LEVEL]),
          .RD_LAT(RUN_RD_LAT[LEVEL])
      ) u_ram (
          .clk  (clk),
          .rst  (rst),
          .we   (bank_we[bank]),
          .waddr(run_row),
          .wdata(run_wdata[bank]),
          .re   (bank_re[bank]),
          .raddr(run_addr[RUN_BANK_W+:RUN_ROW_LEVEL_AW]),
          .rdata(bank_rdata[bank])
      );
    end
  end

  // Steer the answering bank
  // The bank number moves with the read through the RAM stages, as in gr_pool.
  always_ff @(posedge clk) begin
    if (rst) begin
      bank_valid <= '0;
    end else begin
      bank_valid <= RUN_LAT'({bank_valid, run_en});
    end
  end

  always_ff @(posedge clk) begin
    if (run_en) begin
      bank_q[0] <= run_addr[RUN_BANK_W-1:0];
    end
    for (int stage = 1; stage < RUN_LAT; stage++) begin
      if (bank_valid[stage-1]) begin
        bank_q[stage] <= bank_q[stage-1];
      end
    end
  end

  assign run_rdata = bank_rdata[bank_q[RUN_LAT-1]];

endmodule
