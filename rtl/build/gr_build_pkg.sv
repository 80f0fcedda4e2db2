// Route rebuilder types

package gr_build_pkg;
  import gr_pkg::*;

  localparam int unsigned CNT_W = STRIDE + 1;
  localparam int unsigned ROW_W = STRIDE - RUN_BANK_W;
  localparam int unsigned STRIDE_SHIFT = $clog2(STRIDE);
  localparam int unsigned LEN_EXT_W = LEN_W + LEVEL_W + 1;

  // Largest latency of a pool table over the levels
  function automatic int unsigned level_max(input level_table_t lat_table);
    int unsigned most;
    most = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      most = max_lat(most, lat_table[level]);
    end
    return most;
  endfunction

  localparam int unsigned LAT_MAX = max_lat(
      max_lat(level_max(NODE_CTL_RD_LAT), level_max(RUN_CTL_RD_LAT)),
      max_lat(level_max(NODE_WR_LAT), level_max(RUN_WR_LAT))
  );
  localparam int unsigned LAT_W = $clog2(LAT_MAX + 1);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + LAT_MAX + 1);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_DFLT_READ,
    ST_DFLT_DATA,
    ST_DFLT_WRITE,
    ST_NODE_READ,
    ST_NODE_DATA,
    ST_WALK_INDEX,
    ST_WALK_RUN_READ,
    ST_WALK_RUN_DATA,
    ST_WALK_STEP,
    ST_NODE_INIT,
    ST_STREAM_START,
    ST_STREAM,
    ST_NODE_END,
    ST_RUN_REQ,
    ST_RUN_WAIT,
    ST_RUN_COPY,
    ST_NODE_REQ,
    ST_NODE_WAIT,
    ST_NODE_WRITE,
    ST_RETIRE_NODE,
    ST_RETIRE_RUN,
    ST_RETIRE_TAIL,
    ST_RETURN,
    ST_COVER_START,
    ST_COVER_ROW,
    ST_COVER_DATA,
    ST_COVER_WRITE,
    ST_COVER_NEXT,
    ST_COVER_READ,
    ST_COVER_NODE,
    ST_COVER_COUNT,
    ST_COVER_LAST,
    ST_PUBLISH,
    ST_ABORT,
    ST_CPL
  } state_e;

  typedef enum logic [1:0] {
    RES_SAME,
    RES_RUN,
    RES_ROOT
  } result_e;

  typedef enum logic {
    PUB_ROOT,
    PUB_INPLACE
  } publish_e;

endpackage
