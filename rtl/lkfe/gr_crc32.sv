// CRC-32 flow hash

module gr_crc32 #(
    parameter int unsigned DATA_W = 320,
    parameter logic [31:0] POLY = 32'h04C11DB7
) (
    input  logic [      31:0] seed,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc
);

  // Shift the data in from its top bit, one XOR stage per bit
  always_comb begin
    logic [31:0] state;
    logic feedback;
    state = seed;
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      feedback = state[31] ^ data[bit_index];
      state = {state[30:0], 1'b0} ^ (feedback ? POLY : 32'h0);
    end
    crc = state;
  end

endmodule
