// ACL table writes, stash, generation and tuples from the rule engine

interface gr_acl_tbl_if;
  import gr_pkg::*;

  // Bucket write to both lane copies
  // With wr_all set, the write goes to this bucket index of every table
  // and way, which the initialization sweep uses.
  logic                                       wr_en;
  logic                                       wr_all;
  logic [ACL_TABLE_W-1:0]                     wr_table;
  logic                                       wr_way;
  logic [ACL_BUCKET_AW-1:0]                   wr_bucket;
  acl_bucket_t                                wr_data;

  // Stash flops, read by both lanes every cycle
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash;

  // Committed generation and tuples
  logic                                       committed_gen;
  acl_tuple_t [ACL_TABLES-1:0]                tuple;

  modport upd(
      output wr_en,
      output wr_all,
      output wr_table,
      output wr_way,
      output wr_bucket,
      output wr_data,
      output stash,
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
      input stash,
      input committed_gen,
      input tuple
  );
endinterface
