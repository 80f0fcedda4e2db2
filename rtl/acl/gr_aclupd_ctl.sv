// ACL control copy of the bucket RAMs

module gr_aclupd_ctl
  import gr_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Bucket reads of one table, one per way
    input  logic        [ACL_TABLE_W-1:0]                    rd_table,
    input  logic        [            1:0]                    rd_en,
    input  logic        [            1:0][ACL_BUCKET_AW-1:0] rd_bucket,
    output acl_bucket_t [            1:0]                    rd_data,

    // Bucket write, also broadcast to every table and way with wr_all
    input logic                            wr_en,
    input logic                            wr_all,
    input logic        [  ACL_TABLE_W-1:0] wr_table,
    input logic                            wr_way,
    input logic        [ACL_BUCKET_AW-1:0] wr_bucket,
    input acl_bucket_t                     wr_data
);

  acl_bucket_t [ACL_TABLES-1:0][1:0] table_rdata;
  logic [ACL_TABLE_W-1:0] rd_table_q;

  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    for (genvar way = 0; way < 2; way++) begin : g_way
      logic                     selected;
      logic                     en;
      logic                     we;
      logic [ACL_BUCKET_AW-1:0] addr;

      assign selected = wr_all || (wr_table == ACL_TABLE_W'(table_index) && wr_way == way);
      assign en = (wr_en && selected) || (rd_en[way] && rd_table == ACL_TABLE_W'(table_index));
      assign we = wr_en && selected;
      assign addr = wr_en ? wr_bucket : rd_bucket[way];

      gr_ram_sp #(
          .WIDTH (ACL_BUCKET_BITS),
          .DEPTH (ACL_BUCKETS),
          .WR_LAT(ACL_WR_LAT),
          .RD_LAT(ACL_CTL_RD_LAT)
      ) u_ram (
          .clk  (clk),
          .rst  (rst[(1+table_index/8)%RESETS]),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wr_data),
          .rdata(table_rdata[table_index][way])
      );
    end
  end

  // Select the table that was read
  // The engine waits for each read's data before it presents the next, so
  // the table of the read in flight is held until its data returns.
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      rd_table_q <= '0;
    end else if (rd_en != '0) begin
      rd_table_q <= rd_table;
    end
  end

  assign rd_data = table_rdata[rd_table_q];

endmodule
