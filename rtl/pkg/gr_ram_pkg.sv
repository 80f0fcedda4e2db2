// RAM tile geometry and wrapper latencies

package gr_ram_pkg;

  // Tile sizes
  // Arrays over RAM_MACRO_BITS map to tiles of the PDK. No register of a
  // wrapper drives more than RAM_GROUP_TILES tiles, so a larger wrapper is
  // built as a tree of tile groups, each with its own input registers.
  localparam int unsigned RAM_MACRO_BITS = 4096;
`ifdef GR_RAM_GROUP_TILES
  localparam int unsigned RAM_GROUP_TILES = `GR_RAM_GROUP_TILES;
`else
  localparam int unsigned RAM_GROUP_TILES = 32;
`endif

  // Groups behind one cluster register
  // GR_RAM_GROUP_TILES and GR_RAM_CLUSTER_GROUPS shrink the tree for tests,
  // so that small tables have groups and clusters. Neither is set in the
  // shipped build.
`ifdef GR_RAM_CLUSTER_GROUPS
  localparam int unsigned RAM_CLUSTER_GROUPS = `GR_RAM_CLUSTER_GROUPS;
`else
  localparam int unsigned RAM_CLUSTER_GROUPS = 32;
`endif
  localparam int unsigned RF_TILE_W = 64;
  localparam int unsigned RF_TILE_D = 128;
  localparam int unsigned SP_TILE_W = 39;
  localparam int unsigned SP_TILE_D = 2048;

  function automatic int unsigned ceil_div(input int unsigned value, input int unsigned unit);
    return (value + unit - 1) / unit;
  endfunction

  // Whether a tile row lies in rows first to first + size - 1 of a tree
  // The bounds are constants, and a bound at either end of the tree is not
  // compared at all.
  function automatic bit ram_row_in(input int unsigned row, input int unsigned first, input int unsigned size,
                                    input int unsigned rows);
    return ((first == 0) || (row >= first)) && ((first + size >= rows) || (row < first + size));
  endfunction

  // Tile rows of one group, at least one
  function automatic int unsigned ram_group_rows(input int unsigned cols, input int unsigned rows);
    int unsigned full;
    if (cols == 0) begin
      return 0;
    end
    full = (cols < RAM_GROUP_TILES) ? RAM_GROUP_TILES / cols : 1;
    return (full < rows) ? full : rows;
  endfunction

  function automatic int unsigned ram_groups(input int unsigned cols, input int unsigned rows);
    if (cols * rows == 0) begin
      return 0;
    end
    return ceil_div(rows, ram_group_rows(cols, rows));
  endfunction

  // Tiles behind the registers of the first group
  function automatic int unsigned ram_group_tiles(input int unsigned cols, input int unsigned rows);
    return cols * ram_group_rows(cols, rows);
  endfunction

  // Natural latencies of a tile tree
  // A tree has more than one group, or one group of more than
  // RAM_GROUP_TILES tiles. Its writes pass a cluster register and a group
  // register, even with one cluster. Its reads skip the cluster level where
  // the wrapper has one cluster or the read comes as one copy per cluster.
  // Flop arrays and small tile arrays take one cycle either way.
  function automatic bit ram_is_tree(input int unsigned group_tiles, input int unsigned groups);
    return (groups > 1) || (group_tiles > RAM_GROUP_TILES);
  endfunction

  function automatic int unsigned ram_tree_wr_lat(input int unsigned group_tiles, input int unsigned groups);
    return ram_is_tree(group_tiles, groups) ? 3 : 1;
  endfunction

  function automatic int unsigned ram_tree_rd_lat(input int unsigned group_tiles, input int unsigned groups,
                                                  input int unsigned clusters, input int unsigned copies);
    if (!ram_is_tree(group_tiles, groups)) begin
      return 1;
    end
    return ((copies == 1) && (clusters > 1)) ? 3 : 2;
  endfunction

  // Tile columns and rows of each wrapper, zero for a flop array
  function automatic int unsigned ram_1r1w_cols(input int unsigned width, input int unsigned depth);
    return (width * depth <= RAM_MACRO_BITS) ? 0 : ceil_div(width, RF_TILE_W);
  endfunction

  function automatic int unsigned ram_1r1w_rows(input int unsigned width, input int unsigned depth);
    return (width * depth <= RAM_MACRO_BITS) ? 0 : ceil_div(depth, RF_TILE_D);
  endfunction

  // Banks that share a tile row, or one wrapper per bank where they cannot
  function automatic bit ram_pack_shared(input int unsigned width, input int unsigned depth);
    return (width * depth > RAM_MACRO_BITS) && (RF_TILE_W / width >= 2);
  endfunction

  function automatic int unsigned ram_pack_cols(input int unsigned width, input int unsigned depth,
                                                input int unsigned banks);
    if (!ram_pack_shared(width, depth)) begin
      return ram_1r1w_cols(width, depth);
    end
    return ceil_div(banks, RF_TILE_W / width);
  endfunction

  function automatic int unsigned ram_pack_rows(input int unsigned width, input int unsigned depth);
    return ram_1r1w_rows(width, depth);
  endfunction

  function automatic int unsigned ram_sp_cols(input int unsigned width, input int unsigned depth);
    return (width * depth <= RAM_MACRO_BITS) ? 0 : ceil_div(width, SP_TILE_W);
  endfunction

  function automatic int unsigned ram_sp_rows(input int unsigned width, input int unsigned depth);
    return (width * depth <= RAM_MACRO_BITS) ? 0 : ceil_div(depth, SP_TILE_D);
  endfunction

  // Clusters of a tile tree, one for a flop array or a single group
  function automatic int unsigned ram_clusters(input int unsigned cols, input int unsigned rows);
    int unsigned groups;
    groups = ram_groups(cols, rows);
    return (groups > 1) ? ceil_div(groups, RAM_CLUSTER_GROUPS) : 1;
  endfunction

  function automatic int unsigned ram_1r1w_clusters(input int unsigned width, input int unsigned depth);
    return ram_clusters(ram_1r1w_cols(width, depth), ram_1r1w_rows(width, depth));
  endfunction

  function automatic int unsigned ram_pack_clusters(input int unsigned width, input int unsigned depth,
                                                    input int unsigned banks);
    return ram_clusters(ram_pack_cols(width, depth, banks), ram_pack_rows(width, depth));
  endfunction

  function automatic int unsigned ram_pack_groups(input int unsigned width, input int unsigned depth,
                                                  input int unsigned banks);
    return ram_groups(ram_pack_cols(width, depth, banks), ram_pack_rows(width, depth));
  endfunction

  function automatic int unsigned ram_1r1w_groups(input int unsigned width, input int unsigned depth);
    return ram_groups(ram_1r1w_cols(width, depth), ram_1r1w_rows(width, depth));
  endfunction

  function automatic int unsigned ram_wr_lat_of_shape(input int unsigned cols, input int unsigned rows);
    return ram_tree_wr_lat(ram_group_tiles(cols, rows), ram_groups(cols, rows));
  endfunction

  function automatic int unsigned ram_rd_lat_of_shape(input int unsigned cols, input int unsigned rows,
                                                      input int unsigned copies);
    return ram_tree_rd_lat(ram_group_tiles(cols, rows), ram_groups(cols, rows), ram_clusters(cols, rows), copies);
  endfunction

  // Default write latencies, derived from depth
  // A single-port wrapper sends its reads through the same pipe, so its
  // read latency is this one too.
  function automatic int unsigned ram_1r1w_lat(input int unsigned width, input int unsigned depth);
    return ram_wr_lat_of_shape(ram_1r1w_cols(width, depth), ram_1r1w_rows(width, depth));
  endfunction

  // A packed array of one group registers its bank enables once per tile
  // row, because each enable reaches the write mask bits of its bank.
  function automatic int unsigned ram_pack_lat(input int unsigned width, input int unsigned depth,
                                               input int unsigned banks);
    int unsigned cols;
    int unsigned rows;
    cols = ram_pack_cols(width, depth, banks);
    rows = ram_pack_rows(width, depth);
    if (ram_pack_shared(width, depth) && (rows > 1) && !ram_is_tree(ram_group_tiles(cols, rows), ram_groups(cols, rows))) begin
      return 2;
    end
    return ram_wr_lat_of_shape(cols, rows);
  endfunction

  function automatic int unsigned ram_sp_lat(input int unsigned width, input int unsigned depth);
    return ram_wr_lat_of_shape(ram_sp_cols(width, depth), ram_sp_rows(width, depth));
  endfunction

  // Default read latencies of the two-port wrappers
  // The read comes as one copy, or as one copy per cluster of the wrapper.
  function automatic int unsigned ram_1r1w_rd_lat(input int unsigned width, input int unsigned depth,
                                                  input int unsigned copies);
    return ram_rd_lat_of_shape(ram_1r1w_cols(width, depth), ram_1r1w_rows(width, depth), copies);
  endfunction

  function automatic int unsigned ram_pack_rd_lat(input int unsigned width, input int unsigned depth,
                                                  input int unsigned banks, input int unsigned copies);
    return ram_rd_lat_of_shape(ram_pack_cols(width, depth, banks), ram_pack_rows(width, depth), copies);
  endfunction

endpackage
