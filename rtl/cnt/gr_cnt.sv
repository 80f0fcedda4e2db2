// Rule counters

module gr_cnt
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,
          gr_cmd_if.engine cmd,
          gr_cnt_if.cnt    inc,
          gr_csr_if.cnt    csr
);

  // Counter slices
  // Each slice holds 512 identifiers, four rows of ASAP7 register-file
  // tiles, and has its own address and data registers. No register then
  // drives more than 16 tile pins.
  localparam int unsigned SLICE_LIMIT_W = 9;
  localparam int unsigned SLICE_W = (RULE_ID_W > SLICE_LIMIT_W + 1) ? RULE_ID_W - SLICE_LIMIT_W : 1;
  localparam int unsigned SLICES = 1 << SLICE_W;
  localparam int unsigned LOCAL_W = RULE_ID_W - SLICE_W;

  // Snapshot banks
  localparam int unsigned BANK_W = (RULE_ID_W > 4) ? 3 : 1;
  localparam int unsigned BANKS = 1 << BANK_W;
  localparam int unsigned ROW_W = RULE_ID_W - BANK_W;
  localparam int unsigned ROWS = 1 << ROW_W;

  // One sweep copy per lane and one for the snapshot and command side
  localparam int unsigned SIDE = LANES;

  if (LOCAL_W > ROW_W) begin : g_short_sweep
    $error("The sweep does not reach every counter row");
  end

  typedef struct packed {
    logic [CNT_BYTE_W-1:0] bytes;
    logic [CNT_PKT_W-1:0]  packets;
  } count_t;

  localparam int unsigned COUNT_W = $bits(count_t);

  // Spread the reset copies over the register groups
  // Copy 0 resets the command side and the snapshot, the next copies the
  // sum, and each lane then takes one copy for its pipe and one for every
  // six counter slices.
  localparam int unsigned SUM_RESET = 1;
  localparam int unsigned LANE_RESET = SUM_RESET + (COUNT_W + RESET_LOADS - 1) / RESET_LOADS;

  logic [CNT_RESETS-1:0] group_rst;

  for (genvar group = 0; group < CNT_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  // RAM latencies from the tile geometry
  // The forwarding of the three increments ahead and the fixed read time
  // hold for flat tile arrays only, so a slice or bank that would need a
  // tree stops the build.
  localparam int unsigned SLICE_LAT = ram_1r1w_lat(COUNT_W, 1 << LOCAL_W);
  localparam int unsigned SNAPSHOT_LAT = ram_sp_lat(COUNT_W, ROWS);

  if ((SLICE_LAT != 1) || (SNAPSHOT_LAT != 1)) begin : g_tree
    $error("Counter slices and snapshot banks must be flat tile arrays");
  end

  // Initialization sweep
  // Every copy runs the same count. Separate copies keep the lanes and the
  // snapshot from sharing one high fan-out net.
  logic [SIDE:0]            sweeping;
  logic [SIDE:0][ROW_W-1:0] sweep_row;

  for (genvar copy = 0; copy <= SIDE; copy++) begin : g_sweep
    localparam int unsigned SWEEP_RESET = (copy == SIDE) ? 0 : LANE_RESET + copy * CNT_LANE_RESETS;

    always_ff @(posedge clk) begin
      if (group_rst[SWEEP_RESET]) begin
        sweeping[copy]  <= 1'b1;
        sweep_row[copy] <= '0;
      end else if (sweeping[copy]) begin
        sweep_row[copy] <= sweep_row[copy] + 1'b1;
        if (sweep_row[copy] == ROW_W'(ROWS - 1)) begin
          sweeping[copy] <= 1'b0;
        end
      end
    end
  end

  assign csr.cnt_init_done = !sweeping[SIDE];

  // Command state
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_ISSUE,
    ST_LOAD,
    ST_SUM,
    ST_DIFF,
    ST_DONE
  } state_e;

  state_e                  state;
  logic    [RULE_ID_W-1:0] read_id;
  logic    [  SLICE_W-1:0] read_slice;
  logic    [  LOCAL_W-1:0] read_local;
  logic    [   BANK_W-1:0] read_bank;
  logic    [    ROW_W-1:0] read_row;
  count_t  [    LANES-1:0] replica_value;
  count_t                  snapshot_value;
  count_t  [    LANES-1:0] replica_q;
  count_t                  snapshot_q;
  count_t                  sum_q;
  count_t                  total;
  count_t                  delta;
  logic    [    TAG_W-1:0] read_tag;
  opcode_e                 read_opcode;
  count_t                  delta_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the identifier, tag and opcode of a counter read are used.
  cmd_t                    request;
  // verilator lint_on UNUSEDSIGNAL

  assign request    = cmd.cmd_data;

  assign read_slice = read_id[SLICE_W-1:0];
  assign read_local = read_id[RULE_ID_W-1:SLICE_W];
  assign read_bank  = read_id[BANK_W-1:0];
  assign read_row   = read_id[RULE_ID_W-1:BANK_W];

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                   in_valid;
    logic   [RULE_ID_W-1:0] in_id;
    logic   [         15:0] in_bytes;
    logic                   issue_valid;
    logic   [RULE_ID_W-1:0] issue_id;
    logic   [         15:0] issue_bytes;
    logic                   lookup_valid;
    logic   [RULE_ID_W-1:0] lookup_id;
    logic   [         15:0] lookup_bytes;
    logic                   add_valid;
    logic   [RULE_ID_W-1:0] add_id;
    logic   [         15:0] add_bytes;
    logic                   add_from_last;
    logic                   add_from_prior;
    logic                   add_from_oldest;
    count_t                 add_old;
    count_t                 add_base;
    count_t                 add_new;
    logic                   last_valid;
    logic   [RULE_ID_W-1:0] last_id;
    count_t                 last_value;
    logic                   prior_valid;
    logic   [RULE_ID_W-1:0] prior_id;
    count_t                 prior_value;
    count_t                 oldest_value;
    logic                   write_sweep;
    logic   [  LOCAL_W-1:0] write_local;
    count_t                 write_data;
    count_t [   SLICES-1:0] count_rdata;
    count_t [   SLICES-1:0] replica_rdata;
    logic   [   SLICES-1:0] count_sel_q;
    logic   [   SLICES-1:0] replica_sel_q;
    count_t                 count_pick;
    count_t                 replica_pick;

    // Register the increment from the classifier
    always_ff @(posedge clk) begin
      if (group_rst[LANE_RESET+lane*CNT_LANE_RESETS]) begin
        in_valid <= 1'b0;
      end else begin
        in_valid <= inc.inc_valid[lane] && !sweeping[lane];
      end
    end

    always_ff @(posedge clk) begin
      in_id    <= inc.inc_id[lane];
      in_bytes <= inc.inc_bytes[lane];
    end

    // Read the counter, then add one packet and the bytes.
    // The read misses the writes of the three increments just ahead, so
    // their sums are forwarded, the latest first. The identifier compares
    // are made a cycle early to keep them off the adder path.
    always_ff @(posedge clk) begin
      if (group_rst[LANE_RESET+lane*CNT_LANE_RESETS]) begin
        issue_valid  <= 1'b0;
        lookup_valid <= 1'b0;
        add_valid    <= 1'b0;
        last_valid   <= 1'b0;
        prior_valid  <= 1'b0;
      end else begin
        issue_valid  <= in_valid;
        lookup_valid <= issue_valid;
        add_valid    <= lookup_valid;
        last_valid   <= add_valid;
        prior_valid  <= last_valid;
      end
    end

    always_ff @(posedge clk) begin
      issue_id        <= in_id;
      issue_bytes     <= in_bytes;
      lookup_id       <= issue_id;
      lookup_bytes    <= issue_bytes;
      add_id          <= lookup_id;
      add_bytes       <= lookup_bytes;
      add_old         <= count_pick;
      add_from_last   <= add_valid && (add_id == lookup_id);
      add_from_prior  <= last_valid && (last_id == lookup_id);
      add_from_oldest <= prior_valid && (prior_id == lookup_id);
      last_id         <= add_id;
      prior_id        <= last_id;
      last_value      <= add_new;
      prior_value     <= last_value;
      oldest_value    <= prior_value;
    end

    always_comb begin
      if (add_from_last) begin
        add_base = last_value;
      end else if (add_from_prior) begin
        add_base = prior_value;
      end else if (add_from_oldest) begin
        add_base = oldest_value;
      end else begin
        add_base = add_old;
      end
      add_new.packets = add_base.packets + 1'b1;
      add_new.bytes   = add_base.bytes + CNT_BYTE_W'(add_bytes);
    end

    // Pick the write of this cycle, the sweep or the sum
    assign write_sweep = sweeping[lane];
    assign write_local = write_sweep ? sweep_row[lane][LOCAL_W-1:0] : add_id[RULE_ID_W-1:SLICE_W];
    assign write_data  = write_sweep ? '0 : add_new;

    // Counter array and its replica, written together
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      logic                 write_hit;
      logic                 count_hit;
      logic                 replica_hit;
      logic                 write_en_q;
      logic   [LOCAL_W-1:0] write_local_q;
      count_t               write_data_q;
      logic                 count_re_q;
      logic   [LOCAL_W-1:0] count_raddr_q;
      logic                 replica_re_q;
      logic   [LOCAL_W-1:0] replica_raddr_q;

      assign write_hit   = write_sweep || (add_valid && (add_id[SLICE_W-1:0] == SLICE_W'(slice)));
      assign count_hit   = in_valid && (in_id[SLICE_W-1:0] == SLICE_W'(slice));
      assign replica_hit = (state == ST_READ) && (read_slice == SLICE_W'(slice));

      // Register the slice controls
      // The address and data registers load only when their slice is used,
      // which also keeps synthesis from merging them across slices.
      always_ff @(posedge clk) begin
        if (group_rst[LANE_RESET+lane*CNT_LANE_RESETS+1+slice/6]) begin
          write_en_q           <= 1'b0;
          count_re_q           <= 1'b0;
          replica_re_q         <= 1'b0;
          count_sel_q[slice]   <= 1'b0;
          replica_sel_q[slice] <= 1'b0;
        end else begin
          write_en_q           <= write_hit;
          count_re_q           <= count_hit;
          replica_re_q         <= replica_hit;
          count_sel_q[slice]   <= count_re_q;
          replica_sel_q[slice] <= replica_re_q;
        end
      end

      always_ff @(posedge clk) begin
        if (write_hit) begin
          write_local_q <= write_local;
          write_data_q  <= write_data;
        end
        if (count_hit) begin
          count_raddr_q <= in_id[RULE_ID_W-1:SLICE_W];
        end
        if (replica_hit) begin
          replica_raddr_q <= read_local;
        end
      end

      gr_ram_1r1w #(
          .WIDTH (COUNT_W),
          .DEPTH (1 << LOCAL_W),
          .WR_LAT(SLICE_LAT),
          .RD_LAT(SLICE_LAT)
      ) u_count (
          .clk  (clk),
          .rst  (group_rst[LANE_RESET+lane*CNT_LANE_RESETS+1+slice/6]),
          .we   (write_en_q),
          .waddr(write_local_q),
          .wdata(write_data_q),
          .re   (count_re_q),
          .raddr(count_raddr_q),
          .rdata(count_rdata[slice])
      );

      gr_ram_1r1w #(
          .WIDTH (COUNT_W),
          .DEPTH (1 << LOCAL_W),
          .WR_LAT(SLICE_LAT),
          .RD_LAT(SLICE_LAT)
      ) u_replica (
          .clk  (clk),
          .rst  (group_rst[LANE_RESET+lane*CNT_LANE_RESETS+1+slice/6]),
          .we   (write_en_q),
          .waddr(write_local_q),
          .wdata(write_data_q),
          .re   (replica_re_q),
          .raddr(replica_raddr_q),
          .rdata(replica_rdata[slice])
      );
    end

    // Select the slice read in the cycle before
    // A one-hot AND-OR keeps each select register at one load per data bit.
    always_comb begin
      count_pick   = '0;
      replica_pick = '0;
      for (int slice = 0; slice < SLICES; slice++) begin
        count_pick   = count_pick | (count_sel_q[slice] ? count_rdata[slice] : '0);
        replica_pick = replica_pick | (replica_sel_q[slice] ? replica_rdata[slice] : '0);
      end
    end

    assign replica_value[lane] = replica_pick;
  end

  // Snapshot of the totals last returned
  // The sweep writes sum_q, which holds 0 from reset until the first read.
  count_t [BANKS-1:0] snapshot_rdata;
  logic   [BANKS-1:0] snapshot_en_q;
  logic   [BANKS-1:0] snapshot_we_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_snapshot
    logic             bank_hit;
    logic             bank_write;
    logic [ROW_W-1:0] bank_row_q;

    assign bank_hit = sweeping[SIDE] ||
        (((state == ST_READ) || (state == ST_DIFF)) && (read_bank == BANK_W'(bank)));
    assign bank_write = sweeping[SIDE] || (state == ST_DIFF);

    always_ff @(posedge clk) begin
      if (group_rst[0]) begin
        snapshot_en_q[bank] <= 1'b0;
        snapshot_we_q[bank] <= 1'b0;
      end else begin
        snapshot_en_q[bank] <= bank_hit;
        snapshot_we_q[bank] <= bank_write;
      end
    end

    always_ff @(posedge clk) begin
      if (bank_hit) begin
        bank_row_q <= sweeping[SIDE] ? sweep_row[SIDE] : read_row;
      end
    end

    gr_ram_sp #(
        .WIDTH (COUNT_W),
        .DEPTH (ROWS),
        .WR_LAT(SNAPSHOT_LAT)
    ) u_snapshot (
        .clk  (clk),
        .rst  (group_rst[0]),
        .en   (snapshot_en_q[bank]),
        .we   (snapshot_we_q[bank]),
        .addr (bank_row_q),
        .wdata(sum_q),
        .rdata(snapshot_rdata[bank])
    );
  end

  assign snapshot_value = snapshot_rdata[read_bank];

  // Read and clear, one command at a time
  assign cmd.cmd_ready  = (state == ST_IDLE) && !sweeping[SIDE] && !group_rst[0];

  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (cmd.cmd_valid && cmd.cmd_ready) begin
            state <= ST_READ;
          end
        end
        ST_READ:  state <= ST_ISSUE;
        ST_ISSUE: state <= ST_LOAD;
        ST_LOAD:  state <= ST_SUM;
        ST_SUM:   state <= ST_DIFF;
        ST_DIFF:  state <= ST_DONE;
        ST_DONE: begin
          if (cmd.cpl_ready) begin
            state <= ST_IDLE;
          end
        end
        default:  state <= ST_IDLE;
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
    if (state == ST_DIFF) begin
      delta_q <= delta;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_SUM) begin
      sum_q <= total;
    end
    for (int index = 0; index < COUNT_W; index++) begin
      if (group_rst[SUM_RESET+index/RESET_LOADS]) begin
        sum_q[index] <= 1'b0;
      end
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
