// Per-lane pool read port

interface gr_pool_rd_if;
  import gr_pkg::*;

  // Node or root entry read, data NODE_RD_LAT cycles later
  // Copy c serves the tile groups of cluster c. Every copy carries the same
  // request, and copies beyond the level's count are held at zero.
  logic  [NODE_READ_COPIES-1:0]              node_en;
  logic  [NODE_READ_COPIES-1:0][NODE_AW-1:0] node_addr;
  node_t                                     node_rdata;
  root_ext_t                                 root_rdata;

  // Run word read, data RUN_RD_LAT cycles later
  logic  [ RUN_READ_COPIES-1:0]              run_en;
  logic  [ RUN_READ_COPIES-1:0][ RUN_AW-1:0] run_addr;
  run_t                                      run_rdata;

  modport walk(
      output node_en,
      output node_addr,
      input node_rdata,
      input root_rdata,
      output run_en,
      output run_addr,
      input run_rdata
  );
  modport pool(
      input node_en,
      input node_addr,
      output node_rdata,
      output root_rdata,
      input run_en,
      input run_addr,
      output run_rdata
  );
endinterface
