// Control and status registers

module gr_csr
  import gr_pkg::*;
#(
    parameter bit ACL_EN = 1'b0,
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,

    // Register access
    gr_reg_if.regs regs,
    output logic resp_error,

    // Unit configuration and status
    gr_csr_if.csr       csr,
    gr_epoch_if.monitor epoch,

    // Command path events
    input logic cpl_push,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag, opcode and code are logged.
    input cpl_t cpl_push_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic cpl_sent,
    input logic busy,

    output logic init_done,
    output logic irq
);

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_BUILD = 12'h008;
  localparam logic [11:0] ADDR_SIZES = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_ERR_LOG = 12'h014;
  localparam logic [11:0] ADDR_ERR_COUNT = 12'h018;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ADDR_HASH_SEED = 12'h030;
  localparam logic [11:0] ADDR_HASH_ROTATE = 12'h034;
  localparam logic [11:0] ADDR_EPOCH = 12'h040;
  localparam logic [11:0] ADDR_EPOCH_INFLIGHT0 = 12'h044;
  localparam logic [11:0] ADDR_EPOCH_INFLIGHT1 = 12'h048;
  localparam logic [11:0] ADDR_LOOKUPS0 = 12'h050;
  localparam logic [11:0] ADDR_LOOKUPS1 = 12'h054;
  localparam logic [11:0] ADDR_COMMANDS = 12'h058;
  localparam logic [11:0] ADDR_ACL_STATE = 12'h060;
  localparam logic [3:0] PAGE_LEVEL = 4'h1;
  localparam logic [4:0] BLOCK_TUPLE = 5'b00100;
  localparam logic [5:0] BLOCK_RESERVE = 6'b000110;

  localparam logic [31:0] ID_VALUE = 32'h4752_4642;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned ROTATE_W = 5;

  logic [11:0] addr;
  logic [4:0] level_index;
  logic level_hit;
  logic tuple_hit;
  logic [3:0] reserve_index;
  logic reserve_hit;
  logic read_req;
  logic write_req;
  logic mapped;
  logic [31:0] read_value;

  logic [31:0] err_log;
  logic [31:0] err_count;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [31:0] hash_seed;
  logic [ROTATE_W-1:0] hash_rotate;
  logic [31:0] lookups0;
  logic [31:0] lookups1;
  logic [31:0] commands;
  logic cpl_error;

  // Spread the reset copies over the register groups
  logic [CSR_RESETS-1:0] group_rst;

  for (genvar group = 0; group < CSR_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  // verilator lint_off UNUSEDSIGNAL
  // Byte offsets within a word and the epoch releases are not used here.
  logic [1:0] byte_offset;
  logic [LANES-1:0] release_valid;
  logic [LANES-1:0][EPOCH_W-1:0] release_epoch;
  // verilator lint_on UNUSEDSIGNAL

  assign byte_offset = regs.addr[1:0];
  assign release_valid = epoch.release_valid;
  assign release_epoch = epoch.release_epoch;

  // Decode the word address
  assign addr = {regs.addr[11:2], 2'b00};
  assign level_index = regs.addr[7:3];
  assign level_hit = (regs.addr[11:8] == PAGE_LEVEL) && (32'(level_index) < LEVELS);
  assign tuple_hit = (regs.addr[11:7] == BLOCK_TUPLE);
  assign reserve_index = regs.addr[5:2];
  assign reserve_hit = (regs.addr[11:6] == BLOCK_RESERVE) && (32'(reserve_index) < LEVELS);
  assign read_req = regs.req && !regs.write;
  assign write_req = regs.req && regs.write;

  // Byte-lane merge for read-write registers
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // Initialization status
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      init_done <= 1'b0;
    end else begin
      init_done <= csr.pool_init_done && csr.nhop_init_done && csr.alloc_init_done
          && csr.acl_init_done && csr.cnt_init_done;
    end
  end

  assign csr.init_done = init_done;
  assign csr.hash_seed = hash_seed;
  assign csr.hash_rotate = hash_rotate;

  // Error log and count
  assign cpl_error = cpl_push && (cpl_push_data.code != ERR_NONE);

  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      err_log <= '0;
    end else if (cpl_error) begin
      err_log <= {cpl_push_data.tag, 8'(cpl_push_data.opcode), 8'(cpl_push_data.code)};
    end
  end

  always_ff @(posedge clk) begin
    if (group_rst[2]) begin
      err_count <= '0;
    end else if (cpl_error && (err_count != '1)) begin
      err_count <= err_count + 1'b1;
    end
  end

  // Interrupt status, enable and output
  // A new event wins over a clear in the same cycle, so no event is lost.
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      if (write_req && (addr == ADDR_IRQ_STATUS) && regs.wstrb[0]) begin
        irq_status <= (irq_status & ~regs.wdata[IRQ_W-1:0]) | {cpl_push, cpl_error};
      end else begin
        irq_status <= irq_status | {cpl_push, cpl_error};
      end
      if (write_req && (addr == ADDR_IRQ_ENABLE) && regs.wstrb[0]) begin
        irq_enable <= regs.wdata[IRQ_W-1:0];
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // Hash configuration
  always_ff @(posedge clk) begin
    if (group_rst[3]) begin
      hash_seed <= '0;
    end else if (write_req && (addr == ADDR_HASH_SEED)) begin
      hash_seed <= merge(hash_seed, regs.wdata, regs.wstrb);
    end
  end

  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      hash_rotate <= '0;
    end else if (write_req && (addr == ADDR_HASH_ROTATE) && regs.wstrb[0]) begin
      hash_rotate <= regs.wdata[ROTATE_W-1:0];
    end
  end

  // Lookup and completion counters
  always_ff @(posedge clk) begin
    if (group_rst[4]) begin
      lookups0 <= '0;
    end else if (epoch.admit[0]) begin
      lookups0 <= lookups0 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_rst[5]) begin
      lookups1 <= '0;
    end else if (epoch.admit[1]) begin
      lookups1 <= lookups1 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_rst[6]) begin
      commands <= '0;
    end else if (cpl_sent) begin
      commands <= commands + 1'b1;
    end
  end

  // ACL state and tuples, read as 0 in the route build
  logic [31:0] tuple_value;
  logic [31:0] acl_state;

  if (ACL_EN) begin : g_acl
    acl_tuple_t tuple;
    logic [4:0] tuple_index;

    assign tuple_index = regs.addr[6:2];
    assign tuple = (32'(tuple_index) < ACL_TABLES) ?
        csr.acl_tuple[tuple_index[ACL_TABLE_W-1:0]] : '0;
    assign tuple_value = {
      12'd0,
      tuple.dport_exact,
      tuple.sport_exact,
      tuple.protocol_exact,
      tuple.family,
      8'(tuple.dst_len),
      8'(tuple.src_len)
    };
    assign acl_state = {16'(csr.acl_rules), 8'(csr.acl_staged), 7'd0, csr.acl_committed_gen};
  end else begin : g_no_acl
    // verilator lint_off UNUSEDSIGNAL
    // The route build ties these off at the top and shows 0.
    logic unused_acl;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_acl  = ^{csr.acl_tuple, csr.acl_rules, csr.acl_staged, csr.acl_committed_gen};
    assign tuple_value = '0;
    assign acl_state   = '0;
  end

  // Read multiplexer
  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    if (level_hit) begin
      if (regs.addr[2]) begin
        read_value = 32'(csr.run_used[level_index[LEVEL_W-1:0]]);
      end else begin
        read_value = 32'(csr.node_used[level_index[LEVEL_W-1:0]]);
      end
    end else if (reserve_hit) begin
      read_value = csr.reserve_level[reserve_index[LEVEL_W-1:0]];
    end else if (tuple_hit) begin
      read_value = tuple_value;
    end else begin
      unique case (addr)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_VERSION: read_value = VERSION_VALUE;
        ADDR_BUILD: read_value = {8'(V4_LEVELS), 8'(STRIDE), 8'(LEVELS), 7'd0, ACL_EN};
        ADDR_SIZES: read_value = {8'(BUCKET_W), 8'(VRF_W), 8'(GROUP_W), 8'(NH_W)};
        ADDR_STATUS:
        read_value = {
          25'd0,
          csr.cnt_init_done,
          csr.acl_init_done,
          busy,
          csr.alloc_init_done,
          csr.nhop_init_done,
          csr.pool_init_done,
          init_done
        };
        ADDR_ERR_LOG: read_value = err_log;
        ADDR_ERR_COUNT: read_value = err_count;
        ADDR_IRQ_STATUS: read_value = 32'(irq_status);
        ADDR_IRQ_ENABLE: read_value = 32'(irq_enable);
        ADDR_HASH_SEED: read_value = hash_seed;
        ADDR_HASH_ROTATE: read_value = 32'(hash_rotate);
        ADDR_EPOCH: read_value = {csr.limbo_used, 13'd0, epoch.epoch};
        ADDR_EPOCH_INFLIGHT0: read_value = csr.epoch_inflight[3:0];
        ADDR_EPOCH_INFLIGHT1: read_value = csr.epoch_inflight[7:4];
        ADDR_LOOKUPS0: read_value = lookups0;
        ADDR_LOOKUPS1: read_value = lookups1;
        ADDR_COMMANDS: read_value = commands;
        ADDR_ACL_STATE: read_value = acl_state;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      regs.rvalid <= 1'b0;
      resp_error  <= 1'b0;
    end else begin
      regs.rvalid <= read_req;
      resp_error  <= regs.req && !mapped;
    end
  end

  always_ff @(posedge clk) begin
    if (read_req) begin
      regs.rdata <= mapped ? read_value : '0;
    end
  end

endmodule
