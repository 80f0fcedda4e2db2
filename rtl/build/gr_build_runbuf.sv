// Rebuilt run buffers, one per level

module gr_build_runbuf
  import gr_pkg::*;
(
    input  logic                         clk,
    input  logic                         wr_en,
    input  logic [          LEVEL_W-1:0] wr_level,
    input  logic [           STRIDE-1:0] wr_index,
    input  run_t                         wr_data,
    input  logic                         rd_en,
    input  logic [          LEVEL_W-1:0] rd_level,
    input  logic [STRIDE-RUN_BANK_W-1:0] rd_row,
    output run_t [        RUN_BANKS-1:0] rd_data
);

  localparam int unsigned ROWS = FANOUT / RUN_BANKS;
  localparam int unsigned ROW_W = STRIDE - RUN_BANK_W;

  run_t [LEVELS-1:0][RUN_BANKS-1:0] bank_rdata;
  logic [LEVEL_W-1:0] rd_level_q;
  logic [RUN_BANK_W-1:0] wr_bank;
  logic [ROW_W-1:0] wr_row;

  assign wr_bank = wr_index[RUN_BANK_W-1:0];
  assign wr_row  = wr_index[STRIDE-1:RUN_BANK_W];

  // Bank the runs by the low index bits
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bank
      gr_ram_1r1w #(
          .WIDTH(RUN_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .we   (wr_en && (wr_level == LEVEL_W'(level)) && (wr_bank == RUN_BANK_W'(bank))),
          .waddr(wr_row),
          .wdata(wr_data),
          .re   (rd_en && (rd_level == LEVEL_W'(level))),
          .raddr(rd_row),
          .rdata(bank_rdata[level][bank])
      );
    end
  end

  // Select the level that was read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_level_q <= rd_level;
    end
  end

  assign rd_data = bank_rdata[rd_level_q];

endmodule
