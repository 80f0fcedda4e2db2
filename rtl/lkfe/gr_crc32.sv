// CRC-32 flow hash

module gr_crc32 #(
    parameter int unsigned DATA_W = 320,
    parameter logic [31:0] POLY = 32'h04C11DB7
) (
    input  logic [      31:0] seed,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc
);

  localparam int unsigned IN_W = 32 + DATA_W;

  typedef logic [31:0][IN_W-1:0] matrix_t;

  // Build the input mask of every CRC bit at elaboration
  // A serial shift per data bit leaves a chain about 80 cells deep after
  // synthesis without abc, so each output bit is a flat XOR of its inputs.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    logic [IN_W-1:0] feedback;
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      state[out_bit] = '0;
      state[out_bit][DATA_W+out_bit] = 1'b1;
    end
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      feedback = state[31];
      feedback[bit_index] = feedback[bit_index] ^ 1'b1;
      for (int out_bit = 31; out_bit > 0; out_bit--) begin
        state[out_bit] = state[out_bit-1] ^ (POLY[out_bit] ? feedback : '0);
      end
      state[0] = POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  // Reduce the masked seed and data per output bit
  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      crc[out_bit] = ^({seed, data} & MATRIX[out_bit]);
    end
  end

endmodule
