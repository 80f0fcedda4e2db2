// Balanced OR tree

module gr_ram_or_tree #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned INPUTS = 2
) (
    input  logic [INPUTS-1:0][WIDTH-1:0] in_data,
    output logic [ WIDTH-1:0]            out_data
);

  // Split the inputs in halves until one or two remain
  // The tree is written out because a reduction over an array becomes a
  // chain of OR cells, and synthesis runs without ABC to rebalance it.
  if (INPUTS == 1) begin : g_one
    assign out_data = in_data[0];
  end else if (INPUTS == 2) begin : g_two
    assign out_data = in_data[0] | in_data[1];
  end else begin : g_split
    localparam int unsigned LOW = INPUTS / 2;
    localparam int unsigned HIGH = INPUTS - LOW;

    logic [WIDTH-1:0] low_data;
    logic [WIDTH-1:0] high_data;

    gr_ram_or_tree #(
        .WIDTH (WIDTH),
        .INPUTS(LOW)
    ) u_low (
        .in_data (in_data[LOW-1:0]),
        .out_data(low_data)
    );

    gr_ram_or_tree #(
        .WIDTH (WIDTH),
        .INPUTS(HIGH)
    ) u_high (
        .in_data (in_data[INPUTS-1:LOW]),
        .out_data(high_data)
    );

    assign out_data = low_data | high_data;
  end

endmodule
