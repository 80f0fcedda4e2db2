// Table, directory and list requests of a rule engine step

interface gr_aclupd_req_if;
  import gr_pkg::*;
  import gr_aclupd_pkg::*;

  step_request_t                   request;

  // Keep the stash read out of the request. The state copy answers in the
  // same cycle and its data feeds the request, so a shared variable would
  // form a false combinational loop.
  logic                            stash_rd_en;
  logic          [ACL_TABLE_W-1:0] stash_rd_table;
  logic          [ACL_STASH_W-1:0] stash_rd_index;

  modport unit(output request, output stash_rd_en, output stash_rd_table, output stash_rd_index);
  modport engine(input request, input stash_rd_en, input stash_rd_table, input stash_rd_index);
endinterface
