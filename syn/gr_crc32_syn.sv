// Flow hash between registers

module gr_crc32_syn #(
    parameter int unsigned DATA_W = 320
) (
    input  logic              clk,
    input  logic [      31:0] seed,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc
);

  logic [      31:0] seed_q;
  logic [DATA_W-1:0] data_q;
  logic [      31:0] crc_next;

  // Register both sides so that the report times the XOR network alone
  always_ff @(posedge clk) begin
    seed_q <= seed;
    data_q <= data;
    crc    <= crc_next;
  end

  gr_crc32 #(
      .DATA_W(DATA_W)
  ) u_crc (
      .seed(seed_q),
      .data(data_q),
      .crc (crc_next)
  );

endmodule
