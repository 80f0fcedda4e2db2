// Testbench stream and register interfaces

interface gr_fib_stream_if #(
    parameter int unsigned WIDTH = 128
) (
    input logic clk,
    input logic rst
);

  logic             tvalid;
  logic             tready;
  logic [WIDTH-1:0] tdata;
  logic             tlast;

  // Register the handshake so that drivers acting on the falling edge see it
  logic             fire;
  logic [WIDTH-1:0] fire_data;
  logic             fire_last;

  always_ff @(posedge clk) begin
    fire      <= tvalid && tready && !rst;
    fire_data <= tdata;
    fire_last <= tlast;
  end

endinterface

interface gr_fib_axil_if (
    input logic clk,
    input logic rst
);

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  // Registered handshakes and captured responses
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        ar_fire;
  logic        r_fire;
  logic [ 1:0] bresp_q;
  logic [31:0] rdata_q;
  logic [ 1:0] rresp_q;

  always_ff @(posedge clk) begin
    aw_fire <= awvalid && awready && !rst;
    w_fire  <= wvalid && wready && !rst;
    b_fire  <= bvalid && bready && !rst;
    ar_fire <= arvalid && arready && !rst;
    r_fire  <= rvalid && rready && !rst;
    bresp_q <= bresp;
    rdata_q <= rdata;
    rresp_q <= rresp;
  end

endinterface
