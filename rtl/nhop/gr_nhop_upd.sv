// Next-hop and ECMP update engine

module gr_nhop_upd
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    // Four buckets to a lane tile word, RUN_BANKS to a control row
    parameter int unsigned BKT_WR_LAT = max_lat(
        ram_pack_lat(NH_W, GROUPS * BUCKETS / 4, 4), ram_sp_lat(NH_W, GROUPS * BUCKETS / RUN_BANKS)
    ),
    parameter int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS),
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,
          gr_cmd_if.engine  cmd,
          gr_nhop_wr_if.upd wr,
          gr_csr_if.nhop    csr
);

  localparam int unsigned COUNT_W = BUCKET_W + 1;
  localparam int unsigned ROW_W = BUCKET_W - RUN_BANK_W;
  localparam int unsigned ROWS = BUCKETS / RUN_BANKS;
  localparam int unsigned STEP_W = BUCKET_W + 1;

  // Latencies of the control copy and of the engine's own RAMs
  // The control copy is single-port, so a row read passes the write pipe
  // and returns with the write latency.
  localparam int unsigned ROW_LAT = BKT_WR_LAT;
  localparam int unsigned SLOT_LAT = ram_1r1w_lat(BUCKET_W, BUCKETS);
  localparam int unsigned COUNT_LAT = ram_sp_lat(COUNT_W, GROUPS);
  localparam int unsigned LAND_LAT = max_lat(BKT_WR_LAT, NH_WR_LAT);
  localparam int unsigned LAND_W = $clog2(LAND_LAT + 1);

  typedef logic [BUCKETS:0][COUNT_W-1:0] share_table_t;

  typedef enum logic [4:0] {
    S_INIT,
    S_IDLE,
    S_NH_WRITE,
    S_COUNT_WAIT,
    S_DISPATCH,
    S_FILL,
    S_BUCKET_SETTLE,
    S_SCAN_START,
    S_SCAN_LOAD,
    S_SCAN,
    S_PROBE_OLD,
    S_PROBE_NEW,
    S_DECIDE,
    S_TAKE_ABOVE,
    S_TAKE_AT,
    S_GIVE,
    S_RENAME,
    S_COUNT_WRITE,
    S_COMPLETE
  } state_e;

  // Bucket share per member count, floor(BUCKETS / count)
  function automatic share_table_t share_table();
    share_table_t table_value;
    table_value[0] = COUNT_W'(BUCKETS);
    for (int unsigned members = 1; members <= BUCKETS; members++) begin
      table_value[members] = COUNT_W'(BUCKETS / members);
    end
    return table_value;
  endfunction

  localparam share_table_t SHARE = share_table();

  state_e                           state;
  // Route fields of the command are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                             cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  error_e                           code_q;
  logic                             no_change_q;
  logic                             init_done_q;
  logic   [  GROUP_W-1:0]           init_group;
  logic   [   STEP_W-1:0]           step;
  logic   [ BUCKET_W-1:0]           bucket;
  logic   [RUN_BANKS-1:0][NH_W-1:0] row_buf;
  logic   [     NH_W-1:0]           fill_nh;
  logic   [  COUNT_W-1:0]           count_q;
  logic                             old_found_q;
  logic   [ BUCKET_W-1:0]           old_index_q;
  logic                             new_found_q;
  logic   [ BUCKET_W-1:0]           new_index_q;
  logic   [  COUNT_W-1:0]           quota_q;
  logic   [  COUNT_W-1:0]           taken_q;
  logic                             empty;
  logic                             cmd_fire;
  logic                             pass_active;
  logic                             pass_process;
  logic                             pass_last;
  logic   [ BUCKET_W-1:0]           pass_bucket;
  logic                             move;
  logic   [     NH_W-1:0]           move_nh;

  // Reads in flight and writes on their way to the arrays
  logic   [  ROW_LAT-1:0]           row_pending;
  logic                             row_arrive;
  logic   [COUNT_LAT-1:0]           count_pending;
  logic                             count_arrive;
  logic                             write_now;
  logic   [   LAND_W-1:0]           land_wait;
  logic                             settled;

  // Count RAM
  logic                             count_en;
  logic                             count_we;
  logic   [  GROUP_W-1:0]           count_addr;
  logic   [  COUNT_W-1:0]           count_wdata;
  logic   [  COUNT_W-1:0]           count_rdata;

  // Bucket member RAM
  logic                             slot_we;
  logic   [ BUCKET_W-1:0]           slot_waddr;
  logic   [ BUCKET_W-1:0]           slot_wdata;
  logic                             slot_re;
  logic   [ BUCKET_W-1:0]           slot_raddr;
  logic   [ BUCKET_W-1:0]           slot_rdata;

  // Member table
  logic                             members_clear;
  logic   [     NH_W-1:0]           probe_nh;
  logic                             probe_hit;
  logic   [ BUCKET_W-1:0]           probe_index;
  logic                             members_insert;
  logic   [  COUNT_W-1:0]           members_size;
  logic                             members_drop;
  logic                             take_valid;
  logic                             take_ok;
  logic                             give_valid;
  logic   [     NH_W-1:0]           give_nh;

  // Table write port
  logic                             nh_we_q;
  logic   [     NH_W-1:0]           nh_addr_q;
  logic   [NH_DATA_W-1:0]           nh_wdata_q;
  logic                             bkt_we_q;
  logic   [BUCKET_AW-1:0]           bkt_addr_q;
  logic   [     NH_W-1:0]           bkt_wdata_q;
  logic   [   GROUPS-1:0]           group_live_q;

  assign cmd_fire = cmd.cmd_valid && cmd.cmd_ready;
  assign empty = (count_rdata == '0);
  assign bucket = step[BUCKET_W-1:0];

  // Command and completion handshakes
  // Gate both with rst because the state still reads idle or complete in the
  // first reset cycle, and no transfer may happen while reset is asserted.
  assign cmd.cmd_ready = (state == S_IDLE) && csr.init_done && !rst[0];

  // Offer the completion once the last table write has reached its array
  // The drain before the completion is released counts from this cycle.
  assign cmd.cpl_valid = (state == S_COMPLETE) && settled && !rst[0];

  always_comb begin
    cmd.cpl_data = '0;
    cmd.cpl_data.tag = cmd_q.tag;
    cmd.cpl_data.opcode = cmd_q.opcode;
    cmd.cpl_data.code = code_q;
    cmd.cpl_data.no_change = no_change_q;
  end

  assign csr.nhop_init_done = init_done_q;

  // Sequence each command
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      state <= S_INIT;
      init_done_q <= 1'b0;
      init_group <= '0;
    end else begin
      case (state)
        S_INIT: begin
          init_group <= init_group + 1'b1;
          if (init_group == GROUP_W'(GROUPS - 1)) begin
            init_done_q <= 1'b1;
            state <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (cmd_fire) begin
            case (cmd.cmd_data.opcode)
              OP_NH_WRITE: state <= S_NH_WRITE;
              OP_ECMP_BUCKET, OP_ECMP_ADD, OP_ECMP_REMOVE, OP_ECMP_REPLACE: begin
                state <= S_COUNT_WAIT;
              end
              default: state <= S_COMPLETE;
            endcase
          end
        end

        S_NH_WRITE: state <= S_COMPLETE;

        S_COUNT_WAIT: begin
          if (count_arrive) begin
            state <= S_DISPATCH;
          end
        end

        S_DISPATCH: begin
          if (empty) begin
            case (cmd_q.opcode)
              OP_ECMP_BUCKET, OP_ECMP_ADD: state <= S_FILL;
              default: state <= S_COMPLETE;
            endcase
          end else if (cmd_q.opcode == OP_ECMP_BUCKET) begin
            state <= S_BUCKET_SETTLE;
          end else begin
            state <= S_SCAN_START;
          end
        end

        S_FILL: begin
          if (step == STEP_W'(BUCKETS - 1)) begin
            state <= S_COUNT_WRITE;
          end
        end

        S_BUCKET_SETTLE: state <= S_SCAN_START;

        S_SCAN_START: state <= S_SCAN_LOAD;

        S_SCAN_LOAD: begin
          if (row_arrive) begin
            state <= S_SCAN;
          end
        end

        S_SCAN: begin
          if (step == STEP_W'(BUCKETS - 1)) begin
            state <= S_PROBE_OLD;
          end
        end

        S_PROBE_OLD: begin
          state <= (cmd_q.opcode == OP_ECMP_BUCKET) ? S_COUNT_WRITE : S_PROBE_NEW;
        end

        S_PROBE_NEW: state <= S_DECIDE;

        S_DECIDE: begin
          case (cmd_q.opcode)
            OP_ECMP_ADD: begin
              if (old_found_q || members_size == COUNT_W'(BUCKETS)) begin
                state <= S_COMPLETE;
              end else begin
                state <= S_TAKE_ABOVE;
              end
            end
            OP_ECMP_REMOVE: begin
              if (!old_found_q) begin
                state <= S_COMPLETE;
              end else if (members_size == COUNT_W'(1'b1)) begin
                state <= S_COUNT_WRITE;
              end else begin
                state <= S_GIVE;
              end
            end
            default: begin
              state <= (!old_found_q || new_found_q) ? S_COMPLETE : S_RENAME;
            end
          endcase
        end

        S_TAKE_ABOVE: begin
          if (pass_last) begin
            state <= S_TAKE_AT;
          end
        end

        S_TAKE_AT, S_GIVE, S_RENAME: begin
          if (pass_last) begin
            state <= S_COUNT_WRITE;
          end
        end

        S_COUNT_WRITE: begin
          if (settled) begin
            state <= S_COMPLETE;
          end
        end

        S_COMPLETE: begin
          if (settled && cmd.cpl_ready) begin
            state <= S_IDLE;
          end
        end

        default: state <= S_INIT;
      endcase
    end
  end

  // Hold the command and its outcome
  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      cmd_q <= cmd.cmd_data;
    end

    case (state)
      S_IDLE: begin
        code_q <= ERR_BAD_OPCODE;
        no_change_q <= 1'b0;
        case (cmd.cmd_data.opcode)
          OP_NH_WRITE, OP_ECMP_BUCKET, OP_ECMP_ADD, OP_ECMP_REMOVE, OP_ECMP_REPLACE: begin
            code_q <= ERR_NONE;
          end
          default: ;
        endcase
      end

      S_DISPATCH: begin
        if (empty && cmd_q.opcode != OP_ECMP_BUCKET && cmd_q.opcode != OP_ECMP_ADD) begin
          code_q <= ERR_NOT_MEMBER;
        end
      end

      S_DECIDE: begin
        case (cmd_q.opcode)
          OP_ECMP_ADD: begin
            if (old_found_q) begin
              no_change_q <= 1'b1;
            end else if (members_size == COUNT_W'(BUCKETS)) begin
              code_q <= ERR_GROUP_FULL;
            end
          end
          OP_ECMP_REMOVE: begin
            if (!old_found_q) begin
              code_q <= ERR_NOT_MEMBER;
            end
          end
          default: begin
            if (!old_found_q) begin
              code_q <= ERR_NOT_MEMBER;
            end else if (new_found_q) begin
              code_q <= ERR_MEMBER_EXISTS;
            end
          end
        endcase
      end

      default: ;
    endcase
  end

  // Step through buckets
  always_ff @(posedge clk) begin
    case (state)
      S_FILL, S_SCAN, S_TAKE_ABOVE, S_TAKE_AT, S_GIVE, S_RENAME: begin
        step <= pass_last ? '0 : step + 1'b1;
      end
      default: step <= '0;
    endcase
  end

  // Track control copy reads until their row returns
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      row_pending <= '0;
    end else begin
      row_pending[0] <= wr.bkt_re;
      for (int stage = 1; stage < ROW_LAT; stage++) begin
        row_pending[stage] <= row_pending[stage-1];
      end
    end
  end

  assign row_arrive = row_pending[ROW_LAT-1];

  // Latch each row of the control copy as it returns
  always_ff @(posedge clk) begin
    if (row_arrive) begin
      row_buf <= wr.bkt_rdata;
    end
  end

  // Read the next row so that it returns with the last bucket of this one
  always_comb begin
    wr.bkt_re  = 1'b0;
    wr.bkt_row = {cmd_q.group, ROW_W'(0)};
    if (state == S_SCAN_START) begin
      wr.bkt_re = 1'b1;
    end else if (state == S_SCAN && step[RUN_BANK_W-1:0] == RUN_BANK_W'(RUN_BANKS - 1 - ROW_LAT)
                 && step[BUCKET_W-1:RUN_BANK_W] != ROW_W'(ROWS - 1)) begin
      wr.bkt_re  = 1'b1;
      wr.bkt_row = {cmd_q.group, step[BUCKET_W-1:RUN_BANK_W] + 1'b1};
    end
  end

  // Member table controls
  always_comb begin
    members_clear  = (state == S_SCAN_START);
    members_insert = (state == S_SCAN);
    members_drop   = (state == S_DECIDE) && (cmd_q.opcode == OP_ECMP_REMOVE);
    case (state)
      S_SCAN: probe_nh = row_buf[step[RUN_BANK_W-1:0]];
      S_PROBE_NEW: probe_nh = cmd_q.member_new;
      default: probe_nh = cmd_q.member;
    endcase
  end

  // Record probe results
  always_ff @(posedge clk) begin
    if (state == S_PROBE_OLD) begin
      old_found_q <= probe_hit;
      old_index_q <= probe_index;
    end
    if (state == S_PROBE_NEW) begin
      new_found_q <= probe_hit;
      new_index_q <= members_size[BUCKET_W-1:0];
    end
  end

  // Look up the share for the member count after the command
  always_ff @(posedge clk) begin
    if (state == S_DECIDE) begin
      if (cmd_q.opcode == OP_ECMP_ADD) begin
        quota_q <= SHARE[members_size+1'b1];
      end else begin
        quota_q <= SHARE[members_size-1'b1];
      end
    end
  end

  // Pass pipeline, read at step s and process bucket s - SLOT_LAT
  always_comb begin
    case (state)
      S_TAKE_ABOVE, S_TAKE_AT, S_GIVE, S_RENAME: pass_active = 1'b1;
      default: pass_active = 1'b0;
    endcase
    pass_process = pass_active && (step >= STEP_W'(SLOT_LAT));
    pass_bucket  = bucket - BUCKET_W'(SLOT_LAT);
    if (pass_active) begin
      pass_last = (step == STEP_W'(BUCKETS + SLOT_LAT - 1));
    end else begin
      pass_last = (step == STEP_W'(BUCKETS - 1));
    end
  end

  // Decide whether the processed bucket moves
  always_comb begin
    take_valid = 1'b0;
    give_valid = 1'b0;
    move = 1'b0;
    move_nh = cmd_q.member;
    case (state)
      S_TAKE_ABOVE, S_TAKE_AT: begin
        take_valid = pass_process && (taken_q < quota_q) && (slot_rdata != new_index_q);
        move = take_valid && take_ok;
      end
      S_GIVE: begin
        give_valid = pass_process && (slot_rdata == old_index_q);
        move = give_valid;
        move_nh = give_nh;
      end
      S_RENAME: begin
        move = pass_process && (slot_rdata == old_index_q);
        move_nh = cmd_q.member_new;
      end
      default: ;
    endcase
  end

  // Count buckets taken by the new member
  always_ff @(posedge clk) begin
    if (state == S_DECIDE) begin
      taken_q <= '0;
    end else if (move && (state == S_TAKE_ABOVE || state == S_TAKE_AT)) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  gr_nhop_upd_members u_members (
      .clk        (clk),
      .rst        (rst[0]),
      .clear      (members_clear),
      .probe_nh   (probe_nh),
      .probe_hit  (probe_hit),
      .probe_index(probe_index),
      .insert     (members_insert),
      .size       (members_size),
      .drop       (members_drop),
      .drop_index (old_index_q),
      .quota      (quota_q),
      .take_valid (take_valid),
      .take_above (state == S_TAKE_ABOVE),
      .take_member(slot_rdata),
      .take_ok    (take_ok),
      .give_valid (give_valid),
      .give_nh    (give_nh)
  );

  // Member index of every bucket
  always_comb begin
    slot_re = pass_active && (step < STEP_W'(BUCKETS));
    slot_raddr = bucket;
    slot_we = 1'b0;
    slot_waddr = bucket;
    slot_wdata = probe_index;
    if (state == S_SCAN) begin
      slot_we = 1'b1;
    end else if (move && (state == S_TAKE_ABOVE || state == S_TAKE_AT)) begin
      slot_we = 1'b1;
      slot_waddr = pass_bucket;
      slot_wdata = new_index_q;
    end
  end

  gr_ram_1r1w #(
      .WIDTH(BUCKET_W),
      .DEPTH(BUCKETS),
      .WR_LAT(SLOT_LAT),
      .RD_LAT(SLOT_LAT)
  ) u_slot_ram (
      .clk  (clk),
      .rst  (rst[0]),
      .we   (slot_we),
      .waddr(slot_waddr),
      .wdata(slot_wdata),
      .re   (slot_re),
      .raddr(slot_raddr),
      .rdata(slot_rdata)
  );

  // Member count after the command
  always_ff @(posedge clk) begin
    case (state)
      S_DISPATCH: count_q <= COUNT_W'(1'b1);
      S_PROBE_OLD: count_q <= members_size;
      S_DECIDE: begin
        case (cmd_q.opcode)
          OP_ECMP_ADD: count_q <= members_size + 1'b1;
          OP_ECMP_REMOVE: count_q <= members_size - 1'b1;
          default: count_q <= members_size;
        endcase
      end
      default: ;
    endcase
  end

  always_comb begin
    count_en = 1'b0;
    count_we = 1'b0;
    count_addr = cmd_q.group;
    count_wdata = count_q;
    case (state)
      S_INIT: begin
        count_en = 1'b1;
        count_we = 1'b1;
        count_addr = init_group;
        count_wdata = '0;
      end
      S_IDLE: begin
        count_en = cmd_fire;
        count_addr = cmd.cmd_data.group;
      end
      S_COUNT_WRITE: begin
        count_en = settled;
        count_we = settled;
      end
      default: ;
    endcase
  end

  gr_ram_sp #(
      .WIDTH(COUNT_W),
      .DEPTH(GROUPS),
      .WR_LAT(COUNT_LAT),
      .RD_LAT(COUNT_LAT)
  ) u_count_ram (
      .clk  (clk),
      .rst  (rst[0]),
      .en   (count_en),
      .we   (count_we),
      .addr (count_addr),
      .wdata(count_wdata),
      .rdata(count_rdata)
  );

  // Track the count read until its data returns
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      count_pending <= '0;
    end else begin
      count_pending[0] <= count_en && !count_we;
      for (int stage = 1; stage < COUNT_LAT; stage++) begin
        count_pending[stage] <= count_pending[stage-1];
      end
    end
  end

  assign count_arrive = count_pending[COUNT_LAT-1];

  // Hold the fill value
  always_ff @(posedge clk) begin
    if (state == S_DISPATCH) begin
      fill_nh <= (cmd_q.opcode == OP_ECMP_BUCKET) ? cmd_q.nh_index : cmd_q.member;
    end
  end

  // Drive table writes from flops
  always_ff @(posedge clk) begin
    if (rst[0]) begin
      nh_we_q  <= 1'b0;
      bkt_we_q <= 1'b0;
    end else begin
      nh_we_q <= cmd_fire && (cmd.cmd_data.opcode == OP_NH_WRITE);
      bkt_we_q <= (state == S_FILL) || move
          || (state == S_DISPATCH && !empty && cmd_q.opcode == OP_ECMP_BUCKET);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      nh_addr_q  <= cmd.cmd_data.nh_index;
      nh_wdata_q <= cmd.cmd_data.nh_data;
    end

    case (state)
      S_FILL: begin
        bkt_addr_q  <= {cmd_q.group, bucket};
        bkt_wdata_q <= fill_nh;
      end
      S_DISPATCH: begin
        bkt_addr_q  <= {cmd_q.group, cmd_q.bucket};
        bkt_wdata_q <= cmd_q.nh_index;
      end
      default: begin
        bkt_addr_q  <= {cmd_q.group, pass_bucket};
        bkt_wdata_q <= move_nh;
      end
    endcase
  end

  // Count the cycles until the last presented write reaches its array
  // A write presented in cycle t lands at the end of cycle t + LAND_LAT - 1.
  assign write_now = bkt_we_q || nh_we_q;

  always_ff @(posedge clk) begin
    if (rst[0]) begin
      land_wait <= '0;
    end else if ((LAND_LAT > 1) && write_now) begin
      land_wait <= LAND_W'(LAND_LAT - 2);
    end else if (land_wait != '0) begin
      land_wait <= land_wait - 1'b1;
    end
  end

  assign settled = (land_wait == '0) && !((LAND_LAT > 1) && write_now);

  // Mark groups with members once their buckets are in the arrays
  // Lookups take the live bit with the bucket tile's sample, so setting it
  // before the last bucket write lands would pair it with a stale bucket.
  // Every RESET_LOADS live bits take their own reset copy, applied last.
  localparam int unsigned LIVE_PART = (GROUPS < RESET_LOADS) ? GROUPS : RESET_LOADS;

  always_ff @(posedge clk) begin
    if ((state == S_COUNT_WRITE) && settled) begin
      group_live_q[cmd_q.group] <= (count_q != '0);
    end
    for (int part = 0; part < GROUPS / LIVE_PART; part++) begin
      if (rst[(1+part)%RESETS]) begin
        group_live_q[part*LIVE_PART+:LIVE_PART] <= '0;
      end
    end
  end

  assign wr.nh_we = nh_we_q;
  assign wr.nh_addr = nh_addr_q;
  assign wr.nh_wdata = nh_wdata_q;
  assign wr.bkt_we = bkt_we_q;
  assign wr.bkt_addr = bkt_addr_q;
  assign wr.bkt_wdata = bkt_wdata_q;
  assign wr.group_live = group_live_q;

endmodule
