// Table, directory and list requests of a rule engine step

interface gr_aclupd_req_if;
  import gr_pkg::*;
  import gr_aclupd_pkg::*;

  // Control-copy bucket reads, one per way
  logic                                               ctl_issue;
  logic        [  ACL_TABLE_W-1:0]                    ctl_rd_table;
  logic        [              1:0]                    ctl_rd_en;
  logic        [              1:0][ACL_BUCKET_AW-1:0] ctl_rd_bucket;

  // Bucket write to every copy
  logic                                               wr_en;
  logic        [  ACL_TABLE_W-1:0]                    wr_table;
  logic                                               wr_way;
  logic        [ACL_BUCKET_AW-1:0]                    wr_bucket;
  acl_bucket_t                                        wr_data;

  // Stash entry written and read
  logic                                               stash_wr_en;
  logic        [  ACL_STASH_W-1:0]                    stash_wr_index;
  acl_slot_t                                          stash_wr_data;
  logic        [  ACL_TABLE_W-1:0]                    stash_rd_table;
  logic        [  ACL_STASH_W-1:0]                    stash_rd_index;

  // Directory
  logic                                               dir_rd_en;
  logic        [    RULE_ID_W-1:0]                    dir_rd_id;
  logic                                               dir_wr_en;
  logic        [    RULE_ID_W-1:0]                    dir_wr_id;
  dir_entry_t                                         dir_wr_data;

  // Staged list
  logic                                               stage_add;
  logic                                               stage_add_void;
  location_t                                          stage_add_location;
  logic                                               stage_relocate;
  logic                                               stage_clear;

  // Fill counters
  logic                                               fill_up;
  logic                                               fill_down;
  logic        [  ACL_TABLE_W-1:0]                    fill_table;

  modport unit(
      output ctl_issue,
      output ctl_rd_table,
      output ctl_rd_en,
      output ctl_rd_bucket,
      output wr_en,
      output wr_table,
      output wr_way,
      output wr_bucket,
      output wr_data,
      output stash_wr_en,
      output stash_wr_index,
      output stash_wr_data,
      output stash_rd_table,
      output stash_rd_index,
      output dir_rd_en,
      output dir_rd_id,
      output dir_wr_en,
      output dir_wr_id,
      output dir_wr_data,
      output stage_add,
      output stage_add_void,
      output stage_add_location,
      output stage_relocate,
      output stage_clear,
      output fill_up,
      output fill_down,
      output fill_table
  );
  modport engine(
      input ctl_issue,
      input ctl_rd_table,
      input ctl_rd_en,
      input ctl_rd_bucket,
      input wr_en,
      input wr_table,
      input wr_way,
      input wr_bucket,
      input wr_data,
      input stash_wr_en,
      input stash_wr_index,
      input stash_wr_data,
      input stash_rd_table,
      input stash_rd_index,
      input dir_rd_en,
      input dir_rd_id,
      input dir_wr_en,
      input dir_wr_id,
      input dir_wr_data,
      input stage_add,
      input stage_add_void,
      input stage_add_location,
      input stage_relocate,
      input stage_clear,
      input fill_up,
      input fill_down,
      input fill_table
  );
endinterface
