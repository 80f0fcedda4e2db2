// Result queue with bypass

module gr_resq
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned DEPTH   = RESULT_QUEUE_DEPTH,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                in_valid,
    input  logic [RESULT_W-1:0] in_data,
    output logic                out_valid,
    input  logic                out_ready,
    output logic [RESULT_W-1:0] out_data
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HEAD_SLOTS = 2;

  // The prefetch below counts on data one cycle after the read
  localparam int unsigned RAM_LAT = ram_1r1w_lat(RESULT_W, DEPTH);

  // Head slots in front of the RAM
  logic [HEAD_SLOTS-1:0][RESULT_W-1:0] head_data;
  logic [           1:0]               head_count;

  // RAM body
  logic [     PTR_W-1:0]               write_ptr;
  logic [     PTR_W-1:0]               read_ptr;
  logic [   COUNT_W-1:0]               ram_count;
  logic                                read_pending;
  logic [  RESULT_W-1:0]               ram_rdata;

  logic                                pop;
  logic                                bypass;
  logic                                ram_write;
  logic                                ram_read;
  logic [           1:0]               head_room;
  logic [HEAD_SLOTS-1:0][RESULT_W-1:0] head_next;
  logic [           1:0]               head_count_next;

  // Entries held, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   COUNT_W-1:0]               occupancy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid      = (head_count != '0) && !rst;
  assign out_data       = head_data[0];
  assign pop            = out_valid && out_ready;

  // Head slots left once this cycle's pop and the pending read are counted
  assign head_room      = 2'(HEAD_SLOTS) - head_count + 2'(pop) - 2'(read_pending);

  // Bypass the RAM while nothing older sits in it
  // A result may pass the RAM in the cycle that the last RAM entry arrives
  // from its read, behind it. Holding it back would leave the head one
  // entry short and cost a bubble at the next pop.
  assign bypass         = in_valid && (ram_count == '0) && (head_room != '0);
  assign ram_write      = in_valid && !bypass;

  // Prefetch so that a pop every cycle leaves no bubble
  assign ram_read       = (ram_count != '0) && (head_room != '0);

  gr_ram_1r1w #(
      .WIDTH(RESULT_W),
      .DEPTH (DEPTH),
      .WR_LAT(RAM_LAT),
      .RD_LAT(RAM_LAT)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (ram_write),
      .waddr(write_ptr),
      .wdata(in_data),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  // Advance the RAM pointers and counts
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
      head_count   <= '0;
    end else begin
      if (ram_write) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      ram_count    <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending <= ram_read;
      head_count   <= head_count_next;
    end
  end

  // Pop, then append the RAM read and the bypassed result in age order
  always_comb begin
    head_next = head_data;
    head_count_next = head_count;
    if (pop) begin
      head_next[0] = head_data[1];
      head_count_next = head_count_next - 1'b1;
    end
    if (read_pending) begin
      head_next[head_count_next[0]] = ram_rdata;
      head_count_next = head_count_next + 1'b1;
    end
    if (bypass) begin
      head_next[head_count_next[0]] = in_data;
      head_count_next = head_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    head_data <= head_next;
  end

  assign occupancy = COUNT_W'(head_count) + COUNT_W'(read_pending) + ram_count;

endmodule
