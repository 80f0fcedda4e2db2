// Tile group checker

`ifdef GR_ASAP7_MACROS
`ifdef GR_TREE_POOLS

module gr_fib_tile_chk (
    input logic clk,
    input int   root_groups,
    input int   node_groups,
    input int   run_groups,
    input int   bucket_groups,
    input int   acl_groups
);

  // Report the groups of each control copy tree
  // The counts are the group dimension of the read data array inside each
  // wrapper, so they follow the built tree rather than the package formula.
  initial begin
    #0;
    $display("tiles: root table control copy, %0d groups", root_groups);
    $display("tiles: level-1 node control copy, %0d groups", node_groups);
    $display("tiles: level-2 run control copy, %0d groups per bank", run_groups);
    $display("tiles: ECMP bucket control copy, %0d groups per bank", bucket_groups);
    if (acl_groups > 0) begin
      $display("tiles: ACL bucket control copy, %0d groups per table and way", acl_groups);
    end
  end

  // Keep the level-1 node control copy a tree of several groups
  a_node_ctl_groups :
  assert property (@(posedge clk) node_groups >= 2);

endmodule

bind gr_fib gr_fib_tile_chk u_tile_chk (
    .clk          (clk),
    .root_groups  ($size(g_level[0].u_pool.u_node_ctl.g_tree.group_rdata, 1)),
    .node_groups  ($size(g_level[1].u_pool.u_node_ctl.g_tree.group_rdata, 1)),
    .run_groups   ($size(g_level[2].u_pool.g_run_bank[0].u_ctl.g_tree.group_rdata, 1)),
    .bucket_groups($size(u_nhop.g_bkt_bank[0].u_ram.g_tree.group_rdata, 1)),
`ifdef GR_TB_ACL
    .acl_groups   ($size(g_acl.u_aclupd.u_ctl.g_table[0].g_way[0].u_ram.g_tree.group_rdata, 1))
`else
    .acl_groups   (0)
`endif
);

`endif
`endif
