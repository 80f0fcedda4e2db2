// Single-port tile group

module gr_ram_sp_group
  import gr_ram_pkg::*;
#(
    parameter int unsigned ROWS = 4,
    parameter int unsigned COLS = 1,
    parameter bit OUT_REG = 1'b0,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned TILE_AW = $clog2(SP_TILE_D)
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              read_hit,
    input  logic                              read_miss,
    input  logic                              write_hit,
    input  logic [  ROW_W-1:0]                row,
    input  logic [TILE_AW-1:0]                addr,
    input  logic [   COLS-1:0][SP_TILE_W-1:0] wdata,
    output logic [   COLS-1:0][SP_TILE_W-1:0] rdata
);

  logic                                             read_hit_q;
  logic                                             read_miss_q;
  logic                                             write_hit_q;
  logic [  ROW_W-1:0]                               row_q;
  logic [TILE_AW-1:0]                               addr_q;
  logic [   COLS-1:0][SP_TILE_W-1:0]                wdata_q;
  logic [   ROWS-1:0]                               row_en;
  logic [   ROWS-1:0]                               select_q;
  logic [   ROWS-1:0][     COLS-1:0][SP_TILE_W-1:0] tile_rdata;
  logic [   ROWS-1:0][     COLS-1:0][SP_TILE_W-1:0] row_rdata;
  logic [   COLS-1:0][SP_TILE_W-1:0]                group_rdata;

  // Register the group's own copy of the request
  always_ff @(posedge clk) begin
    if (rst) begin
      read_hit_q  <= 1'b0;
      read_miss_q <= 1'b0;
      write_hit_q <= 1'b0;
    end else begin
      read_hit_q  <= read_hit;
      read_miss_q <= read_miss;
      write_hit_q <= write_hit;
    end
  end

  // Load the address copy only on a hit
  // Copies loaded every cycle from one source would be merged by synthesis
  // into a single register that drives every tile of the wrapper.
  always_ff @(posedge clk) begin
    if (read_hit || write_hit) begin
      row_q  <= row;
      addr_q <= addr;
    end
  end

  // Follow the cluster's write data
  // It loads every cycle, with no enable to fan out, because its source
  // changes only on writes to the cluster. The attribute keeps synthesis
  // from merging the copies of the groups.
  (* keep *)
  always_ff @(posedge clk) begin
    wdata_q <= wdata;
  end

  // Decode the tile row inside the group
  for (genvar index = 0; index < ROWS; index++) begin : g_decode
    assign row_en[index] = (read_hit_q || write_hit_q) && (row_q == ROW_W'(index));
  end

  // Keep the row select of the last read
  // A read that falls in another group clears it, so the group then
  // returns zero.
  always_ff @(posedge clk) begin
    if (rst) begin
      select_q <= '0;
    end else if (read_hit_q) begin
      select_q <= row_en;
    end else if (read_miss_q) begin
      select_q <= '0;
    end
  end

  for (genvar index = 0; index < ROWS; index++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
`ifdef GR_ASAP7_MACROS
      fakeram7_2048x39 u_tile (
          .rd_out (tile_rdata[index][col]),
          .addr_in(addr_q),
          .we_in  (write_hit_q),
          .wd_in  (wdata_q[col]),
          .clk    (clk),
          .ce_in  (row_en[index])
      );
`endif

      assign row_rdata[index][col] = tile_rdata[index][col] & {SP_TILE_W{select_q[index]}};
    end
  end

  // Merge the selected row
  gr_ram_or_tree #(
      .WIDTH (COLS * SP_TILE_W),
      .INPUTS(ROWS)
  ) u_rows (
      .in_data (row_rdata),
      .out_data(group_rdata)
  );

  // Register the group's read data inside the tree
  // The tiles and the row select hold between reads, so the register needs
  // no enable.
  if (OUT_REG) begin : g_out_reg
    always_ff @(posedge clk) begin
      rdata <= group_rdata;
    end
  end else begin : g_out_direct
    assign rdata = group_rdata;
  end

endmodule
