// ACL rule engine definitions

package gr_aclupd_pkg;
  import gr_pkg::*;

  localparam int unsigned INDEX_W = (ACL_STASH_W > ACL_SLOT_W) ? ACL_STASH_W : ACL_SLOT_W;
  localparam int unsigned STAGE_COUNT_W = $clog2(ACL_STAGE_DEPTH + 1);
  localparam int unsigned STAGE_INDEX_W = $clog2(ACL_STAGE_DEPTH);
  localparam int unsigned PATH_LENGTH_W = $clog2(ACL_MAX_MOVES + 1);
  localparam int unsigned PATH_INDEX_W = $clog2(ACL_MAX_MOVES);
  localparam int unsigned CANDIDATES = 2 * ACL_SLOTS;
  localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES);

  // Slot of a table, in a bucket or in the stash
  typedef struct packed {
    logic [ACL_TABLE_W-1:0]   table_id;
    logic                     stash;
    logic                     way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    logic [INDEX_W-1:0]       index;
  } location_t;

  typedef struct packed {
    logic      present;
    location_t location;
  } dir_entry_t;

  // Table, directory and list requests of one step
  typedef struct packed {
    // Control-copy bucket reads, one per way
    logic                          ctl_issue;
    logic [ACL_TABLE_W-1:0]        ctl_rd_table;
    logic [1:0]                    ctl_rd_en;
    logic [1:0][ACL_BUCKET_AW-1:0] ctl_rd_bucket;

    // Bucket write to every copy
    logic                     wr_en;
    logic [ACL_TABLE_W-1:0]   wr_table;
    logic                     wr_way;
    logic [ACL_BUCKET_AW-1:0] wr_bucket;
    acl_bucket_t              wr_data;

    // Stash entry written
    logic                   stash_wr_en;
    logic [ACL_STASH_W-1:0] stash_wr_index;
    acl_slot_t              stash_wr_data;

    // Directory
    logic                 dir_rd_en;
    logic [RULE_ID_W-1:0] dir_rd_id;
    logic                 dir_wr_en;
    logic [RULE_ID_W-1:0] dir_wr_id;
    dir_entry_t           dir_wr_data;

    // Staged list
    logic      stage_add;
    logic      stage_add_void;
    location_t stage_add_location;
    logic      stage_relocate;
    logic      stage_clear;

    // Fill counters
    logic                   fill_up;
    logic                   fill_down;
    logic [ACL_TABLE_W-1:0] fill_table;
  } step_request_t;

  localparam int unsigned LOC_W = $bits(location_t);
  localparam int unsigned DIR_W = $bits(dir_entry_t);

  typedef enum logic [4:0] {
    S_SWEEP,
    S_SWEEP_WAIT,
    S_IDLE,
    S_INS_START,
    S_INS_DIR,
    S_INS_HASH,
    S_INS_READ,
    S_INS_PICK,
    S_PATH_HASH,
    S_PATH_READ,
    S_PATH_PICK,
    S_EXEC_READ,
    S_EXEC_DATA,
    S_EXEC_WRITE,
    S_DEL_START,
    S_DEL_DIR,
    S_DEL_DATA,
    S_DEL_DECIDE,
    S_NORM_START,
    S_NORM_READ,
    S_NORM_DATA,
    S_NORM_WRITE,
    S_TUPLE,
    S_CPL
  } state_e;

  // Lowest set bit of a mask
  function automatic logic [CANDIDATE_W-1:0] first_set(input logic [CANDIDATES-1:0] mask);
    logic [CANDIDATE_W-1:0] choice;
    choice = '0;
    for (int index = CANDIDATES - 1; index >= 0; index--) begin
      if (mask[index]) begin
        choice = CANDIDATE_W'(index);
      end
    end
    return choice;
  endfunction

  // First set bit at or after a pseudo-random start, wrapping around
  function automatic logic [CANDIDATE_W-1:0] rotate_pick(input logic [CANDIDATES-1:0] mask,
                                                         input logic [CANDIDATE_W-1:0] start);
    logic [CANDIDATE_W-1:0] choice;
    logic [CANDIDATE_W-1:0] index;
    logic found;
    choice = '0;
    found  = 1'b0;
    for (int offset = 0; offset < CANDIDATES; offset++) begin
      index = start + CANDIDATE_W'(offset);
      if (!found && mask[index]) begin
        choice = index;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic acl_bucket_t replace_slot(
      input acl_bucket_t word, input logic [ACL_SLOT_W-1:0] index, input acl_slot_t slot);
    acl_bucket_t result;
    result = word;
    result[index] = slot;
    return result;
  endfunction

endpackage
