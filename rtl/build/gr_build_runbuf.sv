// Rebuilt run buffer

module gr_build_runbuf
  import gr_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst,
    input  logic [RUN_BANKS-1:0]                        wr_en,
    input  logic [RUN_BANKS-1:0][STRIDE-RUN_BANK_W-1:0] wr_row,
    input  run_t [RUN_BANKS-1:0]                        wr_data,
    input  logic                                        rd_en,
    input  logic [             STRIDE-RUN_BANK_W-1:0]   rd_row,
    output run_t [RUN_BANKS-1:0]                        rd_data
);

  localparam int unsigned ROWS = FANOUT / RUN_BANKS;

  // Bank the runs by the low index bits
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bank
    gr_ram_1r1w #(
        .WIDTH(RUN_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .we   (wr_en[bank]),
        .waddr(wr_row[bank]),
        .wdata(wr_data[bank]),
        .re   (rd_en),
        .raddr(rd_row),
        .rdata(rd_data[bank])
    );
  end

endmodule
