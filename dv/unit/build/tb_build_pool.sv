// Behavioural control copies of every level

module tb_build_pool
  import gr_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic               publish,
    input logic               cpl_valid,
          gr_pool_ctl_if.pool ctl      [LEVELS]
);

  typedef struct {
    longint                      lands;
    longint                      arrives;
    int                          level;
    bit                          is_node;
    bit                          write;
    longint                      addr;
    node_t                       node_data;
    root_ext_t                   root_data;
    logic      [RUN_BANKS-1:0]   mask;
    run_t      [RUN_BANKS-1:0]   run_data;
  } access_t;

  typedef struct {
    longint                      arrives;
    int                          level;
    bit                          is_node;
    node_t                       node_data;
    root_ext_t                   root_data;
    run_t      [RUN_BANKS-1:0]   run_data;
  } answer_t;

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

  // Memory image as updated in the arrays, keyed by level and address
  node_t                                  node_mem   [longint];
  root_ext_t                              root_mem   [longint];
  run_t                                   run_mem    [longint];
  int                                     writes;
  int                                     errors;

  // Accesses presented and not yet made, and read data on its way back
  access_t                                pending    [$];
  answer_t                                answers    [$];
  longint                                 now;
  bit                                     cpl_seen;

  initial begin
    now = 0;
    errors = 0;
    writes = 0;
    cpl_seen = 1'b0;
  end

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

  // Writes presented and not yet in the arrays
  function automatic int unsettled();
    int count;
    count = 0;
    foreach (pending[item]) begin
      if (pending[item].write) count++;
    end
    return count;
  endfunction

  // Make one access in the array
  function automatic void make(access_t access);
    if (access.write && access.is_node) begin
      node_mem[key_of(access.level, access.addr)] = access.node_data;
      if (access.level == 0) begin
        root_mem[access.addr] = access.root_data;
      end
    end else if (access.write) begin
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        if (access.mask[bank]) begin
          run_mem[key_of(access.level, access.addr * RUN_BANKS + bank)] = access.run_data[bank];
        end
      end
    end else begin
      answer_t answer;
      answer.arrives = access.arrives;
      answer.level = access.level;
      answer.is_node = access.is_node;
      answer.node_data = get_node(access.level, access.addr);
      answer.root_data = (access.level == 0) ? get_root(access.addr) : '0;
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        answer.run_data[bank] = get_run(access.level, access.addr * RUN_BANKS + bank);
      end
      answers.push_back(answer);
    end
  endfunction

  // Take the accesses of the cycle
  // An access presented in cycle t is made in the array at the end of
  // cycle t + WR_LAT - 1 of its table, and read data is on rdata in cycle
  // t + the control-copy read latency. Data is scrambled in every other
  // cycle, which is stricter than the wrappers' hold, so a rebuilder that
  // samples in the wrong cycle reads noise.
  always @(posedge clk) begin
    automatic access_t queue[$];

    for (int level = 0; level < LEVELS; level++) begin
      node_rdata[level] <= {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      root_rdata[level] <= ROOT_EXT_W'($urandom);
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        run_rdata[level][bank] <= RUN_W'($urandom);
      end
    end

    if (rst) begin
      pending.delete();
      answers.delete();
      cpl_seen = 1'b0;
    end else begin
      // Present the accesses of this cycle
      for (int level = 0; level < LEVELS; level++) begin
        access_t access;
        if (node_en[level]) begin
          access = '{default: 0};
          access.level = level;
          access.is_node = 1'b1;
          access.write = node_we[level];
          access.addr = longint'(node_addr[level]);
          access.node_data = node_wdata[level];
          access.root_data = root_wdata[level];
          access.lands = now + longint'(NODE_WR_LAT[level]) - 1;
          access.arrives = now + longint'(NODE_CTL_RD_LAT[level]) - 1;
          queue.push_back(access);
        end
        if (run_en[level]) begin
          access = '{default: 0};
          access.level = level;
          access.write = run_we[level];
          access.addr = longint'(run_row[level]);
          access.mask = run_wmask[level];
          access.run_data = run_wdata[level];
          access.lands = now + longint'(RUN_WR_LAT[level]) - 1;
          access.arrives = now + longint'(RUN_CTL_RD_LAT[level]) - 1;
          queue.push_back(access);
        end
      end

      // A publish is presented only after every earlier write is in its array
      foreach (queue[item]) begin
        if (queue[item].write) begin
          writes++;
          if (publish && unsettled() != 0) begin
            errors++;
            $display("  POOL publish at level %0d while %0d writes are not yet in their arrays",
                     queue[item].level, unsettled());
          end
        end
        pending.push_back(queue[item]);
      end

      // A completion is presented only after its writes are in their arrays
      if (cpl_valid && !cpl_seen && unsettled() != 0) begin
        errors++;
        $display("  POOL completion while %0d writes are not yet in their arrays", unsettled());
      end
      cpl_seen = cpl_valid;

      // Make the accesses that reach their arrays in this cycle
      for (int item = 0; item < pending.size();) begin
        if (pending[item].lands <= now) begin
          make(pending[item]);
          pending.delete(item);
        end else begin
          item++;
        end
      end

      // Return the read data due in the next cycle
      for (int item = 0; item < answers.size();) begin
        if (answers[item].arrives <= now) begin
          if (answers[item].is_node) begin
            node_rdata[answers[item].level] <= answers[item].node_data;
            root_rdata[answers[item].level] <= answers[item].root_data;
          end else begin
            run_rdata[answers[item].level] <= answers[item].run_data;
          end
          answers.delete(item);
        end else begin
          item++;
        end
      end
    end
    now++;
  end

endmodule
