// ACL classifier with flat ports

module gr_acl_wrap
  import gr_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst,
    input  logic        [        LANES-1:0]                key_valid,
    input  key_t        [        LANES-1:0]                key,
    input  logic                                           wr_en,
    input  logic                                           wr_all,
    input  logic        [  ACL_TABLE_W-1:0]                wr_table,
    input  logic                                           wr_way,
    input  logic        [ACL_BUCKET_AW-1:0]                wr_bucket,
    input  acl_bucket_t                                    wr_data,
    input  logic                                           stash_wr_en,
    input  logic        [  ACL_STASH_W-1:0]                stash_wr_index,
    input  acl_slot_t                                      stash_wr_data,
    input  logic                                           stash_rd_en,
    input  logic        [  ACL_TABLE_W-1:0]                stash_rd_table,
    input  logic        [  ACL_STASH_W-1:0]                stash_rd_index,
    output acl_slot_t                                      stash_rd_data,
    input  logic                                           committed_gen,
    input  acl_tuple_t  [   ACL_TABLES-1:0]                tuple,
    output acl_res_t    [        LANES-1:0]                res,
    output logic        [        LANES-1:0]                inc_valid,
    output logic        [        LANES-1:0][RULE_ID_W-1:0] inc_id,
    output logic        [        LANES-1:0][         15:0] inc_bytes
);

  gr_acl_key_if key_if ();
  gr_acl_tbl_if tbl_if ();
  gr_acl_res_if res_if ();
  gr_cnt_if cnt_if ();

  assign key_if.valid         = key_valid;
  assign key_if.key           = key;
  assign tbl_if.wr_en         = wr_en;
  assign tbl_if.wr_all        = wr_all;
  assign tbl_if.wr_table      = wr_table;
  assign tbl_if.wr_way        = wr_way;
  assign tbl_if.wr_bucket     = wr_bucket;
  assign tbl_if.wr_data       = wr_data;
  assign tbl_if.stash_wr_en    = stash_wr_en;
  assign tbl_if.stash_wr_index = stash_wr_index;
  assign tbl_if.stash_wr_data  = stash_wr_data;
  assign tbl_if.stash_rd_en    = stash_rd_en;
  assign tbl_if.stash_rd_table = stash_rd_table;
  assign tbl_if.stash_rd_index = stash_rd_index;
  assign stash_rd_data         = tbl_if.stash_rd_data;
  assign tbl_if.committed_gen = committed_gen;
  assign tbl_if.tuple         = tuple;
  assign res                  = res_if.res;
  assign inc_valid            = cnt_if.inc_valid;
  assign inc_id               = cnt_if.inc_id;
  assign inc_bytes            = cnt_if.inc_bytes;

  gr_acl u_acl (
      .clk(clk),
      .rst(rst),
      .key(key_if.acl),
      .tbl(tbl_if.acl),
      .res(res_if.acl),
      .cnt(cnt_if.acl)
  );

endmodule
