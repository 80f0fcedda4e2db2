// Configuration and status between the register block and the units

interface gr_csr_if;
  import gr_pkg::*;

  // Configuration
  logic                           init_done;
  logic [31:0]                    hash_seed;
  logic [4:0]                     hash_rotate;

  // Initialization status
  logic                           pool_init_done;
  logic                           nhop_init_done;
  logic                           alloc_init_done;
  logic                           acl_init_done;
  logic                           cnt_init_done;

  // ACL state
  acl_tuple_t [ACL_TABLES-1:0]    acl_tuple;
  logic                           acl_committed_gen;
  logic [$clog2(ACL_STAGE_DEPTH+1)-1:0] acl_staged;
  logic [RULE_ID_W:0]             acl_rules;

  // Allocator state
  logic [LEVELS-1:0][NODE_AW:0]   node_used;
  logic [LEVELS-1:0][RUN_AW:0]    run_used;
  logic [15:0]                    limbo_used;
  logic [LEVELS-1:0][31:0]        reserve_level;
  logic [EPOCHS-1:0][7:0]         epoch_inflight;

  modport csr(
      output init_done,
      output hash_seed,
      output hash_rotate,
      input pool_init_done,
      input nhop_init_done,
      input alloc_init_done,
      input acl_init_done,
      input cnt_init_done,
      input acl_tuple,
      input acl_committed_gen,
      input acl_staged,
      input acl_rules,
      input node_used,
      input run_used,
      input limbo_used,
      input reserve_level,
      input epoch_inflight
  );
  modport lkfe(input init_done, input hash_seed, input hash_rotate);
  modport pool(output pool_init_done);
  modport nhop(input init_done, output nhop_init_done);
  modport alloc(
      output alloc_init_done,
      output node_used,
      output run_used,
      output limbo_used,
      output reserve_level,
      output epoch_inflight
  );
  modport build(input init_done);
  modport aclupd(
      input init_done,
      output acl_init_done,
      output acl_tuple,
      output acl_committed_gen,
      output acl_staged,
      output acl_rules
  );
  modport cnt(input init_done, output cnt_init_done);
endinterface
