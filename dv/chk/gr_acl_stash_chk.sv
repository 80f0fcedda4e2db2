// ACL stash state checker

module gr_acl_stash_chk
  import gr_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst,
    input slot_state_e [ACL_TABLES-1:0][ACL_STASH-1:0] engine_state
);

  // Gather the classifier's stash, one table at a time
  // A bind cannot loop over the tables, so the entries are reached through
  // the block instance that holds this checker.
  acl_slot_t [ACL_TABLES-1:0][ACL_STASH-1:0] entries;

  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_gather
    assign entries[table_index] = gr_fib.g_acl.u_acl.u_stash_bank.g_table[table_index].u_stash.entries;
  end

  // The rule engine's state copy matches the classifier's stash every cycle
  for (genvar table_index = 0; table_index < ACL_TABLES; table_index++) begin : g_table
    for (genvar entry = 0; entry < ACL_STASH; entry++) begin : g_entry
      a_state_copy :
      assert property (@(posedge clk) disable iff (rst)
          engine_state[table_index][entry] == entries[table_index][entry].state);
    end
  end

endmodule

bind gr_fib gr_acl_stash_chk u_acl_stash_chk (
    .clk         (clk),
    .rst         (rst),
    .engine_state(g_acl.u_aclupd.u_stash.state)
);
