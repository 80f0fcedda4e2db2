// Rule counters

module gr_cnt
  import gr_pkg::*;
(
    input logic            clk,
    input logic            rst,
          gr_cmd_if.engine cmd,
          gr_cnt_if.cnt    inc,
          gr_csr_if.cnt    csr
);

  // Banks by identifier low bits, so that the sweep clears every bank at once
  localparam int unsigned BANK_W = (RULE_ID_W > 4) ? 3 : 1;
  localparam int unsigned BANKS = 1 << BANK_W;
  localparam int unsigned ROW_W = RULE_ID_W - BANK_W;
  localparam int unsigned ROWS = 1 << ROW_W;

  typedef struct packed {
    logic [CNT_BYTE_W-1:0] bytes;
    logic [CNT_PKT_W-1:0]  packets;
  } count_t;

  localparam int unsigned COUNT_W = $bits(count_t);

  // Initialization sweep
  logic             sweeping;
  logic [ROW_W-1:0] sweep_row;

  always_ff @(posedge clk) begin
    if (rst) begin
      sweeping  <= 1'b1;
      sweep_row <= '0;
    end else if (sweeping) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_W'(ROWS - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  assign csr.cnt_init_done = !sweeping;

  // Command state
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_LOAD,
    ST_SUM,
    ST_DIFF,
    ST_DONE
  } state_e;

  state_e                  state;
  logic    [RULE_ID_W-1:0] read_id;
  logic    [   BANK_W-1:0] read_bank;
  logic    [    ROW_W-1:0] read_row;
  logic                    read_en;
  count_t  [    LANES-1:0] replica_value;
  count_t                  snapshot_value;
  count_t  [    LANES-1:0] replica_q;
  count_t                  snapshot_q;
  count_t                  sum_q;
  count_t                  total;
  count_t                  delta;
  logic                    snapshot_we;
  logic    [    TAG_W-1:0] read_tag;
  opcode_e                 read_opcode;
  count_t                  delta_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the identifier, tag and opcode of a counter read are used.
  cmd_t                    request;
  // verilator lint_on UNUSEDSIGNAL

  assign request   = cmd.cmd_data;

  assign read_bank = read_id[BANK_W-1:0];
  assign read_row  = read_id[RULE_ID_W-1:BANK_W];
  assign read_en   = (state == ST_READ);

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                   in_valid;
    logic   [RULE_ID_W-1:0] in_id;
    logic   [         15:0] in_bytes;
    logic                   lookup_valid;
    logic   [RULE_ID_W-1:0] lookup_id;
    logic   [         15:0] lookup_bytes;
    logic                   add_valid;
    logic   [RULE_ID_W-1:0] add_id;
    logic   [         15:0] add_bytes;
    logic                   add_from_last;
    logic                   add_from_prior;
    count_t                 add_old;
    count_t                 add_base;
    count_t                 add_new;
    logic                   last_valid;
    logic   [RULE_ID_W-1:0] last_id;
    count_t                 last_value;
    count_t                 prior_value;
    count_t [    BANKS-1:0] bank_rdata;
    count_t [    BANKS-1:0] replica_rdata;

    // Register the increment from the classifier
    always_ff @(posedge clk) begin
      if (rst) begin
        in_valid <= 1'b0;
      end else begin
        in_valid <= inc.inc_valid[lane] && !sweeping;
      end
    end

    always_ff @(posedge clk) begin
      in_id    <= inc.inc_id[lane];
      in_bytes <= inc.inc_bytes[lane];
    end

    // Read the counter, then add one packet and the bytes.
    // The read misses the two writes issued in the cycles just before the
    // add, so those are forwarded, the later one first. The identifier
    // compares are made a cycle early to keep them off the adder path.
    always_ff @(posedge clk) begin
      if (rst) begin
        lookup_valid <= 1'b0;
        add_valid <= 1'b0;
        last_valid <= 1'b0;
      end else begin
        lookup_valid <= in_valid;
        add_valid <= lookup_valid;
        last_valid <= add_valid;
      end
    end

    always_ff @(posedge clk) begin
      lookup_id <= in_id;
      lookup_bytes <= in_bytes;
      add_id <= lookup_id;
      add_bytes <= lookup_bytes;
      add_old <= bank_rdata[lookup_id[BANK_W-1:0]];
      add_from_last <= add_valid && (add_id == lookup_id);
      add_from_prior <= last_valid && (last_id == lookup_id);
      last_id <= add_id;
      last_value <= add_new;
      prior_value <= last_value;
    end

    always_comb begin
      if (add_from_last) begin
        add_base = last_value;
      end else if (add_from_prior) begin
        add_base = prior_value;
      end else begin
        add_base = add_old;
      end
      add_new.packets = add_base.packets + 1'b1;
      add_new.bytes   = add_base.bytes + CNT_BYTE_W'(add_bytes);
    end

    // Counter array and its replica, written together
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic               write_en;
      logic   [ROW_W-1:0] write_row;
      count_t             write_data;

      assign write_en   = sweeping || (add_valid && (add_id[BANK_W-1:0] == BANK_W'(bank)));
      assign write_row  = sweeping ? sweep_row : add_id[RULE_ID_W-1:BANK_W];
      assign write_data = sweeping ? '0 : add_new;

      gr_ram_1r1w #(
          .WIDTH(COUNT_W),
          .DEPTH(ROWS)
      ) u_count (
          .clk  (clk),
          .we   (write_en),
          .waddr(write_row),
          .wdata(write_data),
          .re   (in_valid && (in_id[BANK_W-1:0] == BANK_W'(bank))),
          .raddr(in_id[RULE_ID_W-1:BANK_W]),
          .rdata(bank_rdata[bank])
      );

      gr_ram_1r1w #(
          .WIDTH(COUNT_W),
          .DEPTH(ROWS)
      ) u_replica (
          .clk  (clk),
          .we   (write_en),
          .waddr(write_row),
          .wdata(write_data),
          .re   (read_en && (read_bank == BANK_W'(bank))),
          .raddr(read_row),
          .rdata(replica_rdata[bank])
      );
    end

    assign replica_value[lane] = replica_rdata[read_bank];
  end

  // Snapshot of the totals last returned
  count_t [BANKS-1:0] snapshot_rdata;

  assign snapshot_we = (state == ST_DIFF);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_snapshot
    gr_ram_sp #(
        .WIDTH(COUNT_W),
        .DEPTH(ROWS)
    ) u_snapshot (
        .clk  (clk),
        .en   (sweeping || ((read_en || snapshot_we) && (read_bank == BANK_W'(bank)))),
        .we   (sweeping || snapshot_we),
        .addr (sweeping ? sweep_row : read_row),
        .wdata(sweeping ? '0 : sum_q),
        .rdata(snapshot_rdata[bank])
    );
  end

  assign snapshot_value = snapshot_rdata[read_bank];

  // Read and clear, one command at a time
  assign cmd.cmd_ready  = (state == ST_IDLE) && !sweeping && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (cmd.cmd_valid && cmd.cmd_ready) begin
            state <= ST_READ;
          end
        end
        ST_READ: state <= ST_LOAD;
        ST_LOAD: state <= ST_SUM;
        ST_SUM:  state <= ST_DIFF;
        ST_DIFF: state <= ST_DONE;
        ST_DONE: begin
          if (cmd.cpl_ready) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Totals of both lanes, less the snapshot, modulo the counter widths
  assign total.packets = replica_q[0].packets + replica_q[1].packets;
  assign total.bytes   = replica_q[0].bytes + replica_q[1].bytes;
  assign delta.packets = sum_q.packets - snapshot_q.packets;
  assign delta.bytes   = sum_q.bytes - snapshot_q.bytes;

  always_ff @(posedge clk) begin
    if ((state == ST_IDLE) && cmd.cmd_valid && cmd.cmd_ready) begin
      read_id <= request.acl_rule.id;
      read_tag <= request.tag;
      read_opcode <= request.opcode;
    end
    if (state == ST_LOAD) begin
      replica_q  <= replica_value;
      snapshot_q <= snapshot_value;
    end
    if (state == ST_SUM) begin
      sum_q <= total;
    end
    if (state == ST_DIFF) begin
      delta_q <= delta;
    end
  end

  // Packets go in data[31:0] and bytes in data[79:32]
  always_comb begin
    cmd.cpl_data = '0;
    cmd.cpl_data.tag = read_tag;
    cmd.cpl_data.opcode = read_opcode;
    cmd.cpl_data.code = ERR_NONE;
    cmd.cpl_data.data = delta_q;
  end

  assign cmd.cpl_valid = (state == ST_DONE);

endmodule
