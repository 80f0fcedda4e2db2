// Allocation, retirement and publish between gr_build and gr_alloc

interface gr_alloc_if;
  import gr_pkg::*;

  // Command bracket: start clears the per-command lists. add_cmd is held
  // for the whole command and keeps an add out of the delete reserve.
  logic               start;
  logic               add_cmd;

  // Node allocation, answered by ack with ok and index
  logic               node_req;
  logic [LEVEL_W-1:0] node_level;
  logic               node_ack;
  logic               node_ok;
  logic [NODE_AW-1:0] node_index;

  // Run block allocation of 2**order words, aligned to its size
  logic               run_req;
  logic [LEVEL_W-1:0] run_level;
  logic [ORDER_W-1:0] run_order;
  logic               run_ack;
  logic               run_ok;
  logic [RUN_AW-1:0]  run_base;

  // Blocks that the publish will replace
  logic               retire_valid;
  logic               retire_ready;
  blk_t               retire_blk;
  logic               retire_full;

  // Publish: the grant cycle is the cycle of the publish write
  logic               publish_req;
  logic               publish_grant;

  // Roll back every allocation of the command and drop its retire list
  logic               abort;
  logic               abort_done;

  // Reclamation state, for the wait-and-retry on exhaustion
  logic               limbo_empty;

  modport build(
      output start,
      output add_cmd,
      output node_req,
      output node_level,
      input node_ack,
      input node_ok,
      input node_index,
      output run_req,
      output run_level,
      output run_order,
      input run_ack,
      input run_ok,
      input run_base,
      output retire_valid,
      input retire_ready,
      output retire_blk,
      input retire_full,
      output publish_req,
      input publish_grant,
      output abort,
      input abort_done,
      input limbo_empty
  );
  modport alloc(
      input start,
      input add_cmd,
      input node_req,
      input node_level,
      output node_ack,
      output node_ok,
      output node_index,
      input run_req,
      input run_level,
      input run_order,
      output run_ack,
      output run_ok,
      output run_base,
      input retire_valid,
      output retire_ready,
      input retire_blk,
      output retire_full,
      input publish_req,
      output publish_grant,
      input abort,
      output abort_done,
      output limbo_empty
  );
endinterface
