// Skid buffer with registered ready

module gr_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             main_valid;
  logic [WIDTH-1:0] main_data;

  assign in_ready = !skid_valid;
  assign out_valid = main_valid;
  assign out_data = main_data;

  // Fill the output stage, park one beat when it stalls
  always_ff @(posedge clk) begin
    if (rst) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready) begin
        main_valid <= skid_valid || in_valid;
        skid_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // Move data with the valid bits
  always_ff @(posedge clk) begin
    if (!main_valid || out_ready) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (in_valid && in_ready && main_valid && !out_ready) begin
      skid_data <= in_data;
    end
  end

endmodule
