// Pool write and control port of one level

interface gr_pool_ctl_if;
  import gr_pkg::*;

  // Node or root entry, written to every copy, read from the control copy
  // Read data arrives NODE_CTL_RD_LAT cycles after the read and holds until
  // the next read's data. A write lands NODE_WR_LAT - 1 cycles after it is
  // presented, and every read presented after the write sees it.
  logic                       node_en;
  logic                       node_we;
  logic [NODE_AW-1:0]         node_addr;
  node_t                      node_wdata;
  root_ext_t                  root_wdata;
  node_t                      node_rdata;
  root_ext_t                  root_rdata;

  // Run row of RUN_BANKS words, written to every copy, read from the control copy
  // Read data arrives RUN_CTL_RD_LAT cycles after the read, and writes
  // follow RUN_WR_LAT like the node entry.
  logic                       run_en;
  logic                       run_we;
  logic [RUN_ROW_AW-1:0]      run_row;
  logic [RUN_BANKS-1:0]       run_wmask;
  run_t [RUN_BANKS-1:0]       run_wdata;
  run_t [RUN_BANKS-1:0]       run_rdata;

  modport build(
      output node_en,
      output node_we,
      output node_addr,
      output node_wdata,
      output root_wdata,
      input node_rdata,
      input root_rdata,
      output run_en,
      output run_we,
      output run_row,
      output run_wmask,
      output run_wdata,
      input run_rdata
  );
  modport pool(
      input node_en,
      input node_we,
      input node_addr,
      input node_wdata,
      input root_wdata,
      output node_rdata,
      output root_rdata,
      input run_en,
      input run_we,
      input run_row,
      input run_wmask,
      input run_wdata,
      output run_rdata
  );
endinterface
