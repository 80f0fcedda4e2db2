// Tile group checker

`ifdef GR_ASAP7_MACROS
`ifdef GR_TREE_POOLS

module gr_fib_tile_chk
  import gr_pkg::*;
  import gr_ram_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input int          root_groups,
    input int          node_groups,
    input int          run_groups,
    input int          bucket_groups,
    input int          acl_groups,
    input logic        node_init_done,
    input logic        node_ctl_en,
    input logic        node_ctl_we,
    input int unsigned node_ctl_addr,
    input logic        node_tile_ce,
    input logic        node_tile_we
);

  // Level-1 node control copy geometry
  // A group holds as many whole tile rows as fit in RAM_GROUP_TILES tiles,
  // so every index from NODE_GROUP_WORDS up sits in the second group.
  localparam int unsigned NODE_TILE_COLUMNS = ceil_div(NODE_W, SP_TILE_W);
  localparam int unsigned NODE_TILE_ROWS = ceil_div(NODE_DEPTH[1], SP_TILE_D);
  localparam int unsigned NODE_GROUP_ROWS = RAM_GROUP_TILES / NODE_TILE_COLUMNS;
  localparam int unsigned NODE_GROUP_WORDS = NODE_GROUP_ROWS * SP_TILE_D;

  longint node_upper_reads = 0;
  longint node_upper_writes = 0;
  longint node_tile_reads = 0;
  longint node_tile_writes = 0;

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
    $display("tiles: level-1 node control copy, second group from node %0d", NODE_GROUP_WORDS);
  end

  // Keep the level-1 node control copy a tree of several groups
  a_node_ctl_groups :
  assert property (@(posedge clk) node_groups >= 2);

  // The row split above must give the group count of the built tree
  a_node_ctl_split :
  assert property (@(posedge clk) 32'(ceil_div(NODE_TILE_ROWS, NODE_GROUP_ROWS)) == node_groups);

  // Count rebuilder accesses to the second group
  // The initialization sweep writes every word, so only accesses after it
  // count. The port count goes by index, and the tile count by the enable of
  // the first tile of the second group, which a miss leaves low.
  always @(posedge clk) begin
    if (!rst && node_init_done && node_ctl_en && node_ctl_addr >= NODE_GROUP_WORDS) begin
      if (node_ctl_we) node_upper_writes++;
      else node_upper_reads++;
    end
    if (!rst && node_init_done && node_tile_ce) begin
      if (node_tile_we) node_tile_writes++;
      else node_tile_reads++;
    end
  end

  // Verdict for a test that must reach the second group
  function automatic bit node_upper_reached();
    $display("tiles: level-1 node control copy, %0d reads and %0d writes from node %0d up",
             node_upper_reads, node_upper_writes, NODE_GROUP_WORDS);
    $display("tiles: level-1 node control copy, %0d reads and %0d writes at a second-group tile",
             node_tile_reads, node_tile_writes);
    return node_upper_reads != 0 && node_upper_writes != 0 && node_tile_reads != 0 &&
        node_tile_writes != 0;
  endfunction

endmodule

bind gr_fib gr_fib_tile_chk u_tile_chk (
    .clk(clk),
    .rst(rst),
    .root_groups($size(g_level[0].u_pool.u_node_ctl.g_tree.group_rdata, 1)),
    .node_groups($size(g_level[1].u_pool.u_node_ctl.g_tree.group_rdata, 1)),
    .run_groups($size(g_level[2].u_pool.g_run_bank[0].u_ctl.g_tree.group_rdata, 1)),
    .bucket_groups($size(u_nhop.g_bkt_bank[0].u_ram.g_tree.group_rdata, 1)),
`ifdef GR_TB_ACL
    .acl_groups($size(g_acl.u_aclupd.u_ctl.g_table[0].g_way[0].u_ram.g_tree.group_rdata, 1)),
`else
    .acl_groups(0),
`endif
    .node_init_done(g_level[1].u_pool.init_done),
    .node_ctl_en(g_level[1].u_pool.u_node_ctl.en),
    .node_ctl_we(g_level[1].u_pool.u_node_ctl.we),
    .node_ctl_addr(32'(g_level[1].u_pool.u_node_ctl.addr)),
    .node_tile_ce  (g_level[1].u_pool.u_node_ctl.g_tree.g_cluster[1].g_group[0].u_group.g_row[0].g_col[0].u_tile.ce_in),
    .node_tile_we  (g_level[1].u_pool.u_node_ctl.g_tree.g_cluster[1].g_group[0].u_group.g_row[0].g_col[0].u_tile.we_in)
);

`endif
`endif
