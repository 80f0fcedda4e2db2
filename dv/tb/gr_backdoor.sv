// Table backdoor for gr_fib testbenches

// Indexes are plain integers, so tables smaller than 2**32 leave bits unread
/* verilator lint_off UNUSEDSIGNAL */
module gr_backdoor;
  import gr_pkg::*;

  localparam int unsigned RUN_SLOTS = LEVELS * RUN_BANKS;

  // Run words, one step per level and bank
  // Generate scopes take only constant indexes, so each step stores its own
  // bank and hands the call on to the next step.
  for (genvar slot = 0; slot < RUN_SLOTS; slot++) begin : g_run
    localparam int unsigned LEVEL = slot / RUN_BANKS;
    localparam int unsigned BANK = slot % RUN_BANKS;

    function automatic void store(input int unsigned row, input run_t word);
      dut.g_level[LEVEL].u_pool.g_run_pair[BANK/2].g_lane[0].u_ram.g_banks.g_bank[BANK%2].u_ram.g_flops.mem[row] = word;
      dut.g_level[LEVEL].u_pool.g_run_pair[BANK/2].g_lane[1].u_ram.g_banks.g_bank[BANK%2].u_ram.g_flops.mem[row] = word;
      dut.g_level[LEVEL].u_pool.g_run_bank[BANK].u_ctl.g_flops.mem[row] = word;
    endfunction

    if (slot == RUN_SLOTS - 1) begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned addr,
                                    input run_t word);
        if (level == LEVEL && addr % RUN_BANKS == BANK) begin
          store(addr / RUN_BANKS, word);
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned level, input int unsigned addr,
                                    input run_t word);
        if (level == LEVEL && addr % RUN_BANKS == BANK) begin
          store(addr / RUN_BANKS, word);
        end else begin
          g_run[slot+1].g_step.visit(level, addr, word);
        end
      endfunction
    end
  end

  // Node words of levels 1 and up, one step per level
  for (genvar level = 1; level < LEVELS; level++) begin : g_node
    if (level == LEVELS - 1) begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned index,
                                    input node_t node);
        if (target == level) begin
          dut.g_level[level].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.u_node_ctl.g_flops.mem[index] = node;
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned target, input int unsigned index,
                                    input node_t node);
        if (target == level) begin
          dut.g_level[level].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = node;
          dut.g_level[level].u_pool.u_node_ctl.g_flops.mem[index] = node;
        end else begin
          g_node[level+1].g_step.visit(target, index, node);
        end
      endfunction
    end
  end

  // Bucket control copy, one step per bank
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_bucket
    if (bank == RUN_BANKS - 1) begin : g_step
      function automatic void visit(input int unsigned addr, input logic [NH_W-1:0] member);
        if (addr % RUN_BANKS == bank) begin
          dut.u_nhop.g_bkt_bank[bank].u_ram.g_flops.mem[addr/RUN_BANKS] = member;
        end
      endfunction
    end else begin : g_step
      function automatic void visit(input int unsigned addr, input logic [NH_W-1:0] member);
        if (addr % RUN_BANKS == bank) begin
          dut.u_nhop.g_bkt_bank[bank].u_ram.g_flops.mem[addr/RUN_BANKS] = member;
        end else begin
          g_bucket[bank+1].g_step.visit(addr, member);
        end
      endfunction
    end
  end

  // Root entry of one VRF and family, level 0
  function automatic void write_root(input logic family, input logic [VRF_W-1:0] vrf,
                                     input node_t node, input root_ext_t ext);
    logic [ROOT_AW-1:0] index;
    index = {family, vrf};
    dut.g_level[0].u_pool.g_node_lane[0].u_ram.g_flops.mem[index] = {ext, node};
    dut.g_level[0].u_pool.g_node_lane[1].u_ram.g_flops.mem[index] = {ext, node};
    dut.g_level[0].u_pool.u_node_ctl.g_flops.mem[index] = {ext, node};
  endfunction

  // Node word at a level of 1 and up
  function automatic void write_node(input int unsigned level, input int unsigned index,
                                     input node_t node);
    if (level == 0 || level >= LEVELS || index >= NODE_DEPTH[level]) begin
      $error("gr_backdoor: node %0d at level %0d is out of range", index, level);
      return;
    end
    g_node[1].g_step.visit(level, index, node);
  endfunction

  // Run word at a level, by run pool address
  function automatic void write_run(input int unsigned level, input int unsigned addr,
                                    input run_t word);
    if (level >= LEVELS || addr >= RUN_DEPTH[level]) begin
      $error("gr_backdoor: run %0d at level %0d is out of range", addr, level);
      return;
    end
    g_run[0].g_step.visit(level, addr, word);
  endfunction

  // Next-hop entry in both lane copies
  function automatic void write_next_hop(input int unsigned index,
                                         input logic [NH_DATA_W-1:0] data);
    dut.u_nhop.g_lane[0].u_nh_ram.g_flops.mem[index] = data;
    dut.u_nhop.g_lane[1].u_nh_ram.g_flops.mem[index] = data;
  endfunction

  // ECMP bucket in every copy
  function automatic void write_bucket(input int unsigned group, input int unsigned bucket,
                                       input logic [NH_W-1:0] member);
    logic [BUCKET_AW-1:0] addr;
    addr = {GROUP_W'(group), BUCKET_W'(bucket)};
    // Lane copies hold four buckets to a word, one bank per bucket slot
    case (addr[1:0])
      2'd0: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd1: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd2: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      default: begin
        dut.u_nhop.g_lane[0].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.u_nhop.g_lane[1].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
    endcase
    g_bucket[0].g_step.visit(32'(addr), member);
  endfunction

endmodule
/* verilator lint_on UNUSEDSIGNAL */
