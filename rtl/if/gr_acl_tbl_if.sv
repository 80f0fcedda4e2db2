// ACL table writes, stash port, generation and tuples from the rule engine

interface gr_acl_tbl_if;
  import gr_pkg::*;

  // Bucket write to both lane copies
  // With wr_all set, the write goes to this bucket index of every table
  // and way, which the initialization sweep uses.
  logic                            wr_en;
  logic                            wr_all;
  logic        [  ACL_TABLE_W-1:0] wr_table;
  logic                            wr_way;
  logic        [ACL_BUCKET_AW-1:0] wr_bucket;
  acl_bucket_t                     wr_data;

  // Stash entry write to table wr_table, landing with the bucket latency
  logic                            stash_wr_en;
  logic        [  ACL_STASH_W-1:0] stash_wr_index;
  acl_slot_t                       stash_wr_data;

  // Stash entry read, answered ACL_CTL_RD_LAT cycles later and held
  logic                            stash_rd_en;
  logic        [  ACL_TABLE_W-1:0] stash_rd_table;
  logic        [  ACL_STASH_W-1:0] stash_rd_index;
  acl_slot_t                       stash_rd_data;

  // Committed generation and tuples
  logic                            committed_gen;
  acl_tuple_t  [   ACL_TABLES-1:0] tuple;

  modport upd(
      output wr_en,
      output wr_all,
      output wr_table,
      output wr_way,
      output wr_bucket,
      output wr_data,
      output stash_wr_en,
      output stash_wr_index,
      output stash_wr_data,
      output stash_rd_en,
      output stash_rd_table,
      output stash_rd_index,
      input stash_rd_data,
      output committed_gen,
      output tuple
  );
  modport acl(
      input wr_en,
      input wr_all,
      input wr_table,
      input wr_way,
      input wr_bucket,
      input wr_data,
      input stash_wr_en,
      input stash_wr_index,
      input stash_wr_data,
      input stash_rd_en,
      input stash_rd_table,
      input stash_rd_index,
      output stash_rd_data,
      input committed_gen,
      input tuple
  );
endinterface
