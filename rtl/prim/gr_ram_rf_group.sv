// Register file tile group

module gr_ram_rf_group
  import gr_ram_pkg::*;
#(
    parameter int unsigned ROWS = 4,
    parameter int unsigned COLS = 1,
    parameter bit MASKED = 1'b0,
    parameter bit OUT_REG = 1'b0,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned TILE_AW = $clog2(RF_TILE_D)
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              read_hit,
    input  logic                              read_miss,
    input  logic [  ROW_W-1:0]                read_row,
    input  logic [TILE_AW-1:0]                read_addr,
    input  logic [   COLS-1:0]                write,
    input  logic [  ROW_W-1:0]                write_row,
    input  logic [TILE_AW-1:0]                write_addr,
    input  logic [   COLS-1:0][RF_TILE_W-1:0] wdata,
    input  logic [   COLS-1:0][RF_TILE_W-1:0] wmask,
    output logic [   COLS-1:0][RF_TILE_W-1:0] rdata
);

  logic                                             read_hit_q;
  logic                                             read_miss_q;
  logic [   COLS-1:0]                               write_q;
  logic [  ROW_W-1:0]                               read_row_q;
  logic [TILE_AW-1:0]                               read_addr_q;
  logic [  ROW_W-1:0]                               write_row_q;
  logic [TILE_AW-1:0]                               write_addr_q;
  logic [   COLS-1:0][RF_TILE_W-1:0]                wdata_q;
  logic [   COLS-1:0][RF_TILE_W-1:0]                tile_wmask;
  logic [   ROWS-1:0]                               row_read;
  logic [   ROWS-1:0]                               row_write;
  logic [   ROWS-1:0]                               select_q;
  logic [   ROWS-1:0][     COLS-1:0][RF_TILE_W-1:0] tile_rdata;
  logic [   ROWS-1:0][     COLS-1:0][RF_TILE_W-1:0] row_rdata;
  logic [   COLS-1:0][RF_TILE_W-1:0]                group_rdata;

  // Register the group's own copy of the request
  always_ff @(posedge clk) begin
    if (rst) begin
      read_hit_q  <= 1'b0;
      read_miss_q <= 1'b0;
      write_q     <= '0;
    end else begin
      read_hit_q  <= read_hit;
      read_miss_q <= read_miss;
      write_q     <= write;
    end
  end

  // Load the read address copy only on a hit
  // Copies loaded every cycle from one source would be merged by synthesis
  // into a single register that drives every tile of the wrapper.
  always_ff @(posedge clk) begin
    if (read_hit) begin
      read_row_q  <= read_row;
      read_addr_q <= read_addr;
    end
  end

  // Follow the cluster's write registers
  // These load every cycle, with no enable to fan out, because their source
  // changes only on writes to the cluster. The attribute keeps synthesis
  // from merging the copies of the groups.
  (* keep *)
  always_ff @(posedge clk) begin
    write_row_q  <= write_row;
    write_addr_q <= write_addr;
    wdata_q      <= wdata;
  end

  // Register the write mask where the banks share a tile word
  if (MASKED) begin : g_mask
    logic [COLS-1:0][RF_TILE_W-1:0] wmask_q;

    (* keep *)
    always_ff @(posedge clk) begin
      wmask_q <= wmask;
    end

    assign tile_wmask = wmask_q;
  end else begin : g_no_mask
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS-1:0][RF_TILE_W-1:0] unused_wmask;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_wmask = wmask;
    assign tile_wmask   = '1;
  end

  // Decode the tile row inside the group
  for (genvar row = 0; row < ROWS; row++) begin : g_decode
    assign row_read[row]  = read_hit_q && (read_row_q == ROW_W'(row));
    assign row_write[row] = write_row_q == ROW_W'(row);
  end

  // Keep the row select of the last read
  // A read that falls in another group clears it, so the group then
  // returns zero.
  always_ff @(posedge clk) begin
    if (rst) begin
      select_q <= '0;
    end else if (read_hit_q) begin
      select_q <= row_read;
    end else if (read_miss_q) begin
      select_q <= '0;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
`ifdef GR_ASAP7_MACROS
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .wclk     (clk),
          .rdata_out(tile_rdata[row][col]),
          .wen_in   (row_write[row] && write_q[col]),
          .ren_in   (row_read[row]),
          .raddr_in (read_addr_q),
          .waddr_in (write_addr_q),
          .wdata_in (wdata_q[col]),
          .wmask_in (tile_wmask[col])
      );
`endif

      assign row_rdata[row][col] = tile_rdata[row][col] & {RF_TILE_W{select_q[row]}};
    end
  end

  // Merge the selected row
  gr_ram_or_tree #(
      .WIDTH (COLS * RF_TILE_W),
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
