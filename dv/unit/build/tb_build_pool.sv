// Behavioural control copies of every level

module tb_build_pool
  import gr_pkg::*;
(
    input logic               clk,
          gr_pool_ctl_if.pool ctl[LEVELS]
);

  // Flattened ports
  logic      [LEVELS-1:0]                 node_en;
  logic      [LEVELS-1:0]                 node_we;
  logic      [LEVELS-1:0][   NODE_AW-1:0] node_addr;
  node_t     [LEVELS-1:0]                 node_wdata;
  root_ext_t [LEVELS-1:0]                 root_wdata;
  node_t     [LEVELS-1:0]                 node_rdata;
  root_ext_t [LEVELS-1:0]                 root_rdata;
  logic      [LEVELS-1:0]                 run_en;
  logic      [LEVELS-1:0]                 run_we;
  logic      [LEVELS-1:0][RUN_ROW_AW-1:0] run_row;
  logic      [LEVELS-1:0][ RUN_BANKS-1:0] run_wmask;
  run_t      [LEVELS-1:0][ RUN_BANKS-1:0] run_wdata;
  run_t      [LEVELS-1:0][ RUN_BANKS-1:0] run_rdata;

  // Memory image, keyed by level and address
  node_t                                  node_mem   [longint];
  root_ext_t                              root_mem   [longint];
  run_t                                   run_mem    [longint];
  int                                     writes;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign node_en[level] = ctl[level].node_en;
    assign node_we[level] = ctl[level].node_we;
    assign node_addr[level] = ctl[level].node_addr;
    assign node_wdata[level] = ctl[level].node_wdata;
    assign root_wdata[level] = ctl[level].root_wdata;
    assign run_en[level] = ctl[level].run_en;
    assign run_we[level] = ctl[level].run_we;
    assign run_row[level] = ctl[level].run_row;
    assign run_wmask[level] = ctl[level].run_wmask;
    assign run_wdata[level] = ctl[level].run_wdata;
    assign ctl[level].node_rdata = node_rdata[level];
    assign ctl[level].root_rdata = root_rdata[level];
    assign ctl[level].run_rdata = run_rdata[level];
  end

  function automatic longint key_of(int level, longint addr);
    return (longint'(level) << 32) | addr;
  endfunction

  function automatic node_t get_node(int level, longint addr);
    return node_mem.exists(key_of(level, addr)) ? node_mem[key_of(level, addr)] : '0;
  endfunction

  function automatic root_ext_t get_root(longint addr);
    return root_mem.exists(addr) ? root_mem[addr] : '0;
  endfunction

  function automatic run_t get_run(int level, longint addr);
    return run_mem.exists(key_of(level, addr)) ? run_mem[key_of(level, addr)] : '0;
  endfunction

  function automatic void clear();
    node_mem.delete();
    root_mem.delete();
    run_mem.delete();
    writes = 0;
  endfunction

  // Read one cycle late, write at once; data is scrambled on idle cycles
  always @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      node_rdata[level] <= {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      root_rdata[level] <= ROOT_EXT_W'($urandom);
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        run_rdata[level][bank] <= RUN_W'($urandom);
      end
      if (node_en[level] && node_we[level]) begin
        writes++;
        node_mem[key_of(level, longint'(node_addr[level]))] = node_wdata[level];
        if (level == 0) begin
          root_mem[longint'(node_addr[level])] = root_wdata[level];
        end
      end else if (node_en[level]) begin
        node_rdata[level] <= get_node(level, longint'(node_addr[level]));
        root_rdata[level] <= (level == 0) ? get_root(longint'(node_addr[level])) : '0;
      end
      if (run_en[level] && run_we[level]) begin
        writes++;
        for (int bank = 0; bank < RUN_BANKS; bank++) begin
          if (run_wmask[level][bank]) begin
            run_mem[key_of(level, longint'(run_row[level])*RUN_BANKS+bank)] =
                run_wdata[level][bank];
          end
        end
      end else if (run_en[level]) begin
        for (int bank = 0; bank < RUN_BANKS; bank++) begin
          run_rdata[level][bank] <= get_run(level, longint'(run_row[level]) * RUN_BANKS + bank);
        end
      end
    end
  end

endmodule
