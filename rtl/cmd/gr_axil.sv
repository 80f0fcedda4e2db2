// AXI4-Lite register slave

module gr_axil (
    input logic clk,
    input logic rst,

    // Write address, data and response
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,

    // Read address and data
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Register port
    gr_reg_if.host regs,
    input logic resp_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic        aw_full;
  logic [11:0] aw_addr;
  logic        w_full;
  logic [31:0] w_data;
  logic [ 3:0] w_strb;
  logic        ar_full;
  logic [11:0] ar_addr;
  logic        write_pending;
  logic        read_pending;
  logic        read_first;
  logic        write_go;
  logic        read_go;
  logic        write_issue;
  logic        read_issue;

  // Hold every ready low during reset so that no transfer is taken in reset
  assign s_axil_awready = !aw_full && !rst;
  assign s_axil_wready = !w_full && !rst;
  assign s_axil_arready = !ar_full && !rst;

  // Pick one request per cycle, alternating when both wait
  assign write_go = aw_full && w_full && !write_pending && !s_axil_bvalid;
  assign read_go = ar_full && !read_pending && !s_axil_rvalid;
  assign write_issue = write_go && (!read_go || !read_first);
  assign read_issue = read_go && (!write_go || read_first);

  assign regs.req = write_issue || read_issue;
  assign regs.write = write_issue;
  assign regs.addr = write_issue ? aw_addr : ar_addr;
  assign regs.wdata = w_data;
  assign regs.wstrb = w_strb;

  // Address and data holding registers
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_full <= 1'b0;
      w_full <= 1'b0;
      ar_full <= 1'b0;
      read_first <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
      end else if (write_issue) begin
        aw_full <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full <= 1'b1;
      end else if (write_issue) begin
        w_full <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full <= 1'b1;
      end else if (read_issue) begin
        ar_full <= 1'b0;
      end
      if (write_issue) begin
        read_first <= 1'b1;
      end else if (read_issue) begin
        read_first <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Responses, one cycle after the request
  always_ff @(posedge clk) begin
    if (rst) begin
      write_pending <= 1'b0;
      read_pending  <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      write_pending <= write_issue;
      read_pending  <= read_issue;
      if (write_pending) begin
        s_axil_bresp <= resp_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (read_pending) begin
        s_axil_rresp <= resp_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (write_pending) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (read_pending) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      s_axil_rdata <= regs.rvalid ? regs.rdata : '0;
    end
  end

endmodule
