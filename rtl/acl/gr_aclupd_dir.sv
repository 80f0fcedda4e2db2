// ACL rule directory

module gr_aclupd_dir
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 16
) (
    input  logic                 clk,
    input  logic                 rst,
    output logic                 init_done,
    input  logic                 rd_en,
    input  logic [RULE_ID_W-1:0] rd_id,
    output logic                 rd_valid,
    output logic [    WIDTH-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [RULE_ID_W-1:0] wr_id,
    input  logic [    WIDTH-1:0] wr_data
);

  // Eight banks cleared together keep the sweep at ACL_RULES / 8 cycles
  localparam int unsigned BANK_W = (RULE_ID_W > 4) ? 3 : RULE_ID_W - 1;
  localparam int unsigned BANKS = 1 << BANK_W;
  localparam int unsigned ROW_W = RULE_ID_W - BANK_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned LAT = ram_sp_lat(WIDTH, ROWS);

  logic [ BANKS-1:0][WIDTH-1:0] bank_rdata;
  logic [BANK_W-1:0]            rd_bank_q;
  logic [   LAT-1:0]            rd_pending;
  logic [ ROW_W-1:0]            sweep_row;
  logic                         sweeping;

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweeping  <= 1'b1;
      sweep_row <= '0;
      init_done <= 1'b0;
    end else if (sweeping) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_W'(ROWS - 1)) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic             rd_hit;
    logic             wr_hit;
    logic             en;
    logic             we;
    logic [ROW_W-1:0] addr;
    logic [WIDTH-1:0] wdata;

    assign rd_hit = rd_en && rd_id[BANK_W-1:0] == BANK_W'(bank);
    assign wr_hit = wr_en && wr_id[BANK_W-1:0] == BANK_W'(bank);
    assign en = sweeping || rd_hit || wr_hit;
    assign we = sweeping || wr_hit;
    assign addr = sweeping ? sweep_row : wr_hit ? wr_id[RULE_ID_W-1:BANK_W] : rd_id[RULE_ID_W-1:BANK_W];
    assign wdata = sweeping ? '0 : wr_data;

    gr_ram_sp #(
        .WIDTH (WIDTH),
        .DEPTH (ROWS),
        .WR_LAT(LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_bank_q <= '0;
    end else if (rd_en) begin
      rd_bank_q <= rd_id[BANK_W-1:0];
    end
  end

  // Mark the cycle in which the read data arrives
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_pending <= '0;
    end else begin
      rd_pending[0] <= rd_en;
      for (int stage = 1; stage < LAT; stage++) begin
        rd_pending[stage] <= rd_pending[stage-1];
      end
    end
  end

  assign rd_valid = rd_pending[LAT-1];
  assign rd_data  = bank_rdata[rd_bank_q];

endmodule
