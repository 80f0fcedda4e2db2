// Next-hop resolve and result queue testbench

module tb_gr_nhop;
  import gr_pkg::*;
  import gr_ram_pkg::*;

  bit running = 1'b1;

  localparam int unsigned SEED = 32'h6b2d_91c3;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned IDLE_LIMIT = 5_000;
  localparam int unsigned NH_USED = 256;
  localparam int unsigned GROUPS_LIVE = 12;
  localparam int unsigned GROUPS_USED = 16;
  localparam int unsigned NHOP_LATENCY = RESOLVE_CYCLES + OUTPUT_CYCLES;
  localparam int unsigned GUARD_GROUP = GROUPS_USED;
  localparam int unsigned GUARD_GAP = 24;

  // Table latencies, worked out from the geometry apart from the unit
  // A lookup presents its bucket read on arrival and samples the bucket tile
  // and the live bit one cycle less than the lower of the bucket latencies
  // later. It presents the next-hop read two cycles after arrival and is
  // released when the tile samples it.
  localparam int unsigned BKT_WR_LAT = max_lat(
      ram_pack_lat(NH_W, GROUPS * BUCKETS / 4, 4), ram_sp_lat(NH_W, GROUPS * BUCKETS / RUN_BANKS)
  );
  localparam int unsigned BKT_RD_LAT = ram_pack_rd_lat(NH_W, GROUPS * BUCKETS / 4, 4, 1);
  localparam int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS);
  localparam int unsigned NH_RD_LAT = ram_1r1w_rd_lat(NH_DATA_W, NEXT_HOPS, 1);
  localparam int unsigned SAMPLE_DELAY = ((BKT_RD_LAT < BKT_WR_LAT) ? BKT_RD_LAT : BKT_WR_LAT) - 1;
  localparam int unsigned RELEASE_DELAY = 2 + ((NH_RD_LAT < NH_WR_LAT) ? NH_RD_LAT : NH_WR_LAT) - 1;

  // A guard-group token may give the old or the new answer of the command
  // in flight, and it must give what the tables held at its bucket sample.
  typedef struct {
    result_t     result;
    bit          guard;
    result_t     old_result;
    result_t     new_result;
    bit          old_ok;
    bit          new_ok;
    bit          window;
    int unsigned cycle;
  } expect_t;

  // Token between its arrival and its bucket sample
  typedef struct {
    lookup_t     token;
    acl_res_t    acl;
    expect_t     entry;
    int unsigned sample;
  } arrival_t;

  // Bucket write between its presentation and its array update
  typedef struct {
    logic [BUCKET_AW-1:0] addr;
    logic [NH_W-1:0]      data;
    int unsigned          land;
  } landing_t;

  // Stimulus starts from a known value and the clocked process moves it on
  /* verilator lint_off PROCASSINIT */
  logic                                  clk = 1'b0;
  logic                                  rst = 1'b1;
  logic        [LANES-1:0]               in_valid = '0;
  lookup_t     [LANES-1:0]               in_token = '0;
  acl_res_t    [LANES-1:0]               acl_res = '0;
  logic        [LANES-1:0]               res_ready = '0;
  int unsigned                           cycle = 0;
  /* verilator lint_on PROCASSINIT */
  logic        [LANES-1:0]               res_valid;
  logic        [LANES-1:0][RESULT_W-1:0] res_data;

  gr_lookup_if in0_if ();
  gr_lookup_if in1_if ();
  gr_acl_res_if acl_if ();
  gr_epoch_if epoch_if ();
  gr_credit_if credit_if ();
  gr_cmd_if cmd_if ();
  gr_csr_if csr_if ();

  assign in0_if.valid       = in_valid[0];
  assign in0_if.token       = in_token[0];
  assign in1_if.valid       = in_valid[1];
  assign in1_if.token       = in_token[1];
  assign acl_if.res         = acl_res;
  assign csr_if.init_done   = !rst;
  assign csr_if.hash_seed   = '0;
  assign csr_if.hash_rotate = '0;
  assign epoch_if.epoch     = '0;
  assign epoch_if.admit     = '0;

  gr_nhop dut (
      .clk      (clk),
      .rst      (rst),
      .in0      (in0_if.dst),
      .in1      (in1_if.dst),
      .acl      (acl_if.nhop),
      .epoch    (epoch_if.nhop),
      .credit   (credit_if.nhop),
      .cmd      (cmd_if.engine),
      .csr      (csr_if.nhop),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data (res_data)
  );

  // Table model
  logic        [NH_DATA_W-1:0] nh_table      [       NEXT_HOPS];
  logic        [     NH_W-1:0] bucket_table  [GROUPS * BUCKETS];
  bit                          group_live    [          GROUPS];
  int unsigned                 nh_pool       [         NH_USED];

  // Scoreboard
  int unsigned                 passed;
  int unsigned                 failed;
  int unsigned                 last_progress;
  expect_t                     expected      [           LANES] [              $];
  int                          credits       [           LANES];
  int unsigned                 last_take     [           LANES];
  bit                          head_seen     [           LANES];
  int unsigned                 sent_count    [           LANES];
  int unsigned                 taken_count   [           LANES];
  logic        [    EPOCH_W:0] release_hist  [           LANES] [RELEASE_DELAY+1];
  int unsigned                 offer_percent;
  int unsigned                 ready_percent;
  bit                          stall         [           LANES];
  bit                          acl_random;

  // Member guard phase
  bit                          guard_phase;
  bit                          window_open;
  bit                          guard_live;
  logic        [     NH_W-1:0] guard_member;
  bit                          guard_live_new;
  logic        [     NH_W-1:0] guard_member_new;
  logic        [     NH_W-1:0] guard_shadow  [           LANES] [         BUCKETS];
  arrival_t                    arrivals      [           LANES] [              $];
  landing_t                    landings      [              $];
  int unsigned                 window_old;
  int unsigned                 window_new;
  int unsigned                 guard_results;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Clock, stopped at the end so that the run finishes on the verdict line
  initial begin
    while (running) #1 clk = ~clk;
  end

  // Reference resolve, with the guard group's state given by the caller
  function automatic result_t resolve_with(input lookup_t token, input acl_res_t acl,
                                           input bit override, input bit live,
                                           input logic [NH_W-1:0] member);
    result_t result;
    bit target_live;
    bit guarded;
    logic found;
    logic is_default;
    logic [LEN_W-1:0] len;
    target_t target;
    leaf_t leaf;
    leaf = leaf_t'(token.run.payload);
    found = 1'b0;
    is_default = 1'b0;
    len = '0;
    target = '0;
    if (leaf.len != 0) begin
      found = 1'b1;
      len = leaf.len;
      target = leaf.target;
    end else if (token.dflt_valid) begin
      found = 1'b1;
      is_default = 1'b1;
      target = token.dflt_target;
    end
    if (acl.hit && (acl.action == ACT_REDIRECT)) begin
      found  = 1'b1;
      target = acl.target;
    end
    guarded = override && target.ecmp && (int'(target.index[GROUP_W-1:0]) == GUARD_GROUP);
    target_live = guarded ? live : group_live[target.index[GROUP_W-1:0]];
    if (found && target.ecmp && !target_live) begin
      found = 1'b0;
    end

    result = '0;
    result.acl_hit = acl.hit;
    result.acl_rule = acl.hit ? 16'(acl.rule_id) : 16'h0;
    result.tclass = (acl.hit && (acl.action == ACT_REMARK)) ? acl.tclass : token.prio;
    if (acl.hit && (acl.action == ACT_DENY)) begin
      result.status = STATUS_DENY;
    end else if (!found) begin
      result.status = STATUS_MISS;
    end else begin
      result.status = STATUS_HIT;
      result.ecmp = target.ecmp;
      result.is_default = is_default;
      result.len = len;
      if (target.ecmp) begin
        result.group = target.index[GROUP_W-1:0];
        result.nh_index =
            guarded ? member : bucket_table[{target.index[GROUP_W-1:0], token.bucket}];
      end else begin
        result.nh_index = target.index;
      end
      result.nh_data = nh_table[result.nh_index];
    end
    return result;
  endfunction

  function automatic result_t model_result(input lookup_t token, input acl_res_t acl);
    return resolve_with(token, acl, 1'b0, 1'b0, '0);
  endfunction

  // Random targets over the loaded part of the tables
  function automatic target_t random_target();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 55) begin
      return '{ecmp: 1'b0, index: NH_W'(nh_pool[$urandom_range(NH_USED-1)])};
    end
    return '{ecmp: 1'b1, index: NH_W'($urandom_range(GROUPS_USED - 1))};
  endfunction

  function automatic lookup_t random_token();
    lookup_t token;
    token = '0;
    token.dst = {$urandom, $urandom, $urandom, $urandom};
    token.vrf = VRF_W'($urandom);
    token.family = 1'($urandom);
    token.prio = 3'($urandom);
    token.bucket = BUCKET_W'($urandom);
    token.epoch = EPOCH_W'($urandom);
    token.done = 1'b1;
    if ($urandom_range(99) < 70) begin
      token.run = run_leaf(LEN_W'($urandom_range(128, 1)), random_target());
    end else begin
      token.run = run_leaf('0, random_target());
    end
    token.dflt_valid  = 1'($urandom);
    token.dflt_target = random_target();
    return token;
  endfunction

  // Token through the guard group, without an ACL result
  // A fill writes bucket BUCKETS - 1 last, so only a lookup of that bucket
  // can meet a stale word next to a live bit set too early. Lane 0 always
  // reads it and lane 1 in half of its lookups.
  function automatic lookup_t guard_token(input int lane);
    lookup_t token;
    token = random_token();
    token.run = run_leaf(LEN_W'($urandom_range(128, 1)), '{ecmp: 1'b1, index: NH_W'(GUARD_GROUP)});
    if (lane == 0 || $urandom_range(1) == 0) begin
      token.bucket = BUCKET_W'(BUCKETS - 1);
    end
    return token;
  endfunction

  function automatic acl_res_t random_acl();
    acl_res_t acl;
    acl = '0;
    if (acl_random && $urandom_range(99) < 40) begin
      acl.hit = 1'b1;
      acl.rule_id = RULE_ID_W'($urandom);
      acl.action = acl_action_e'($urandom_range(3));
      acl.target = random_target();
      acl.tclass = 3'($urandom);
    end
    return acl;
  endfunction

  // Scoreboard and stimulus, one step per clock
  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;

      // Open the answer window at the command's acceptance and close it at
      // its completion. A token that arrives from the completion on must
      // give the new answer.
      if (guard_phase && !rst) begin
        if (cmd_if.cmd_valid && cmd_if.cmd_ready) begin
          window_open = 1'b1;
        end
        if (window_open && cmd_if.cpl_valid) begin
          window_open  = 1'b0;
          guard_live   = guard_live_new;
          guard_member = guard_member_new;
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        result_t result;
        expect_t head;
        int unsigned due;

        // Release two cycles after the token, with its epoch
        if (!rst) begin
          check(
              epoch_if.release_valid[lane] == release_hist[lane][RELEASE_DELAY][EPOCH_W] &&
                (!epoch_if.release_valid[lane] ||
                 epoch_if.release_epoch[lane] == release_hist[lane][RELEASE_DELAY][EPOCH_W-1:0]),
              $sformatf("lane %0d epoch release", lane));
        end
        for (int stage = RELEASE_DELAY; stage > 0; stage--) begin
          release_hist[lane][stage] = release_hist[lane][stage-1];
        end
        release_hist[lane][1] = {in_valid[lane] && !rst, in_token[lane].epoch};

        if (rst) begin
          check(!res_valid[lane] && !credit_if.credit[lane], $sformatf(
                "lane %0d active in reset", lane));
          expected[lane].delete();
          arrivals[lane].delete();
          landings.delete();
          credits[lane]   = RESULT_QUEUE_DEPTH;
          head_seen[lane] = 1'b0;
          last_take[lane] = 0;
          for (int stage = 0; stage <= RELEASE_DELAY; stage++) begin
            release_hist[lane][stage] = '0;
          end
          // Keep offering so that a token lands in the first cycle after reset
          in_valid[lane]  <= 1'b1;
          in_token[lane]  <= guard_phase ? guard_token(lane) : random_token();
          acl_res[lane]   <= random_acl();
          res_ready[lane] <= 1'b1;
          continue;
        end

        // Record the token that entered in this cycle
        if (in_valid[lane]) begin
          arrival_t arrival;
          arrival.token = in_token[lane];
          arrival.acl = acl_res[lane];
          arrival.sample = cycle + SAMPLE_DELAY;
          arrival.entry = '{default: '0};
          arrival.entry.cycle = cycle;
          arrival.entry.result = model_result(in_token[lane], acl_res[lane]);
          if (guard_phase) begin
            arrival.entry.guard = 1'b1;
            arrival.entry.window = window_open;
            arrival.entry.old_ok = 1'b1;
            arrival.entry.new_ok = window_open;
            arrival.entry.old_result =
                resolve_with(in_token[lane], acl_res[lane], 1'b1, guard_live, guard_member);
            arrival.entry.new_result = resolve_with(
                in_token[lane], acl_res[lane], 1'b1, guard_live_new, guard_member_new);
          end
          arrivals[lane].push_back(arrival);
          sent_count[lane]++;
        end

        // Resolve guard-group tokens with the tables as their bucket sample saw them
        while (arrivals[lane].size() != 0 && arrivals[lane][0].sample == cycle) begin
          arrival_t arrival;
          arrival = arrivals[lane].pop_front();
          if (arrival.entry.guard) begin
            arrival.entry.result = resolve_with(
                arrival.token,
                arrival.acl,
                1'b1,
                dut.wr_if.group_live[GUARD_GROUP],
                guard_shadow[lane][arrival.token.bucket]
            );
          end
          expected[lane].push_back(arrival.entry);
        end

        // First presentation and handshake of each result
        check(credit_if.credit[lane] == (res_valid[lane] && res_ready[lane]), $sformatf(
              "lane %0d credit", lane));
        if (expected[lane].size() != 0) begin
          head = expected[lane][0];
          due  = head.cycle + NHOP_LATENCY;
          if (last_take[lane] + 1 > due) begin
            due = last_take[lane] + 1;
          end
          if (!head_seen[lane]) begin
            check(res_valid[lane] == (cycle >= due), $sformatf(
                  "lane %0d result presented %0s, due %0d",
                  lane,
                  res_valid[lane] ? "early" : "late",
                  due
                  ));
          end
        end else begin
          check(!res_valid[lane], $sformatf("lane %0d result without token", lane));
        end
        if (res_valid[lane]) begin
          head_seen[lane] = 1'b1;
        end
        if (res_valid[lane] && res_ready[lane] && expected[lane].size() != 0) begin
          head   = expected[lane].pop_front();
          result = result_t'(res_data[lane]);
          check(result == head.result, $sformatf(
                "lane %0d result %0h, expected %0h", lane, result, head.result));
          if (head.guard) begin
            check((head.old_ok && result == head.old_result)
                  || (head.new_ok && result == head.new_result), $sformatf(
                  "lane %0d guard group result %0h, old %0h%0s, new %0h%0s",
                  lane,
                  result,
                  head.old_result,
                  head.old_ok ? "" : " (too late)",
                  head.new_result,
                  head.new_ok ? "" : " (too early)"
                  ));
            guard_results++;
            if (head.window && result == head.old_result) begin
              window_old++;
            end else if (head.window && result == head.new_result) begin
              window_new++;
            end
          end
          head_seen[lane] = 1'b0;
          last_take[lane] = cycle;
          taken_count[lane]++;
          last_progress = cycle;
        end

        // Credits as the intake would count them
        if (in_valid[lane]) begin
          credits[lane]--;
        end
        if (credit_if.credit[lane]) begin
          credits[lane]++;
        end
        check(credits[lane] >= 0 && credits[lane] <= RESULT_QUEUE_DEPTH, $sformatf(
              "lane %0d credits %0d", lane, credits[lane]));

        // Offer the next token while a credit is free
        if (credits[lane] > 0 && $urandom_range(99) < offer_percent) begin
          in_valid[lane] <= 1'b1;
        end else begin
          in_valid[lane] <= 1'b0;
        end
        in_token[lane] <= guard_phase ? guard_token(lane) : random_token();
        acl_res[lane]  <= random_acl();
        res_ready[lane] <= !stall[lane] && ($urandom_range(99) < ready_percent);
      end

      // Land bucket writes of the guard group after this cycle's samples
      if (rst) begin
        landings.delete();
      end else if (dut.wr_if.bkt_we) begin
        landings.push_back('{addr: dut.wr_if.bkt_addr, data: dut.wr_if.bkt_wdata,
                             land: cycle + BKT_WR_LAT - 1});
      end
      while (landings.size() != 0 && landings[0].land == cycle) begin
        landing_t landing;
        landing = landings.pop_front();
        if (int'(landing.addr[BUCKET_AW-1:BUCKET_W]) == GUARD_GROUP) begin
          for (int lane = 0; lane < LANES; lane++) begin
            guard_shadow[lane][landing.addr[BUCKET_W-1:0]] = landing.data;
          end
        end
      end

      if (cycle > WATCHDOG_CYCLES || cycle > last_progress + IDLE_LIMIT) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Front-door table writes through the update engine
  task automatic send_command(input cmd_t command);
    cmd_if.cmd_valid <= 1'b1;
    cmd_if.cmd_data  <= command;
    cmd_if.cpl_ready <= 1'b1;
    do begin
      @(posedge clk);
    end while (!cmd_if.cmd_ready);
    cmd_if.cmd_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!cmd_if.cpl_valid);
    last_progress = cycle;
  endtask

  task automatic write_next_hop(input int unsigned index, input logic [NH_DATA_W-1:0] data);
    cmd_t command;
    command = '0;
    command.opcode = OP_NH_WRITE;
    command.nh_index = NH_W'(index);
    command.nh_data = data;
    send_command(command);
    nh_table[index] = data;
  endtask

  // Give an empty group its first member, which fills every bucket and makes it live
  task automatic add_first_member(input int unsigned group, input int unsigned member);
    cmd_t command;
    command = '0;
    command.opcode = OP_ECMP_ADD;
    command.group = GROUP_W'(group);
    command.member = NH_W'(member);
    send_command(command);
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      bucket_table[{GROUP_W'(group), BUCKET_W'(bucket)}] = NH_W'(member);
    end
    group_live[group] = 1'b1;
  endtask

  // Write one bucket into both lane copies, four buckets to a RAM word
  task automatic write_lane_bucket(input logic [BUCKET_AW-1:0] addr, input logic [NH_W-1:0] member);
    case (addr[1:0])
      2'd0: begin
        dut.g_lane[0].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.g_lane[1].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd1: begin
        dut.g_lane[0].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.g_lane[1].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      2'd2: begin
        dut.g_lane[0].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.g_lane[1].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
      default: begin
        dut.g_lane[0].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
        dut.g_lane[1].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]] = member;
      end
    endcase
  endtask

  // Read one bucket of a lane copy
  function automatic logic [NH_W-1:0] read_lane_bucket(input int lane,
                                                        input logic [BUCKET_AW-1:0] addr);
    logic [NH_W-1:0] value[LANES][4];
    value[0][0] = dut.g_lane[0].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[0][1] = dut.g_lane[0].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[0][2] = dut.g_lane[0].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[0][3] = dut.g_lane[0].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[1][0] = dut.g_lane[1].u_bkt_ram.g_banks.g_bank[0].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[1][1] = dut.g_lane[1].u_bkt_ram.g_banks.g_bank[1].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[1][2] = dut.g_lane[1].u_bkt_ram.g_banks.g_bank[2].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    value[1][3] = dut.g_lane[1].u_bkt_ram.g_banks.g_bank[3].u_ram.g_flops.mem[addr[BUCKET_AW-1:2]];
    return value[lane][addr[1:0]];
  endfunction

  // Spread the buckets of a live group over random next hops in the lane copies
  task automatic scatter_buckets(input int unsigned group);
    logic [BUCKET_AW-1:0] addr;
    logic [NH_W-1:0] member;
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      addr = {GROUP_W'(group), BUCKET_W'(bucket)};
      member = NH_W'(nh_pool[$urandom_range(NH_USED-1)]);
      write_lane_bucket(addr, member);
      bucket_table[addr] = member;
    end
  endtask

  task automatic load_groups();
    for (int unsigned group = 0; group < GROUPS_LIVE; group++) begin
      add_first_member(group, nh_pool[$urandom_range(NH_USED-1)]);
      if (group % 4 != 0) begin
        scatter_buckets(group);
      end
    end
  endtask

  // Run one member command on the guard group while every cycle of both
  // lanes looks it up, and see both answers inside the command's window
  task automatic guard_command(input opcode_e opcode, input int unsigned member,
                               input bit live_after, input string what);
    cmd_t command;
    command = '0;
    command.opcode = opcode;
    command.group = GROUP_W'(GUARD_GROUP);
    command.member = NH_W'(member);
    window_old = 0;
    window_new = 0;
    guard_live_new = live_after;
    guard_member_new = live_after ? NH_W'(member) : guard_member;
    send_command(command);
    wait_cycles(GUARD_GAP);
    check(!window_open && guard_live == live_after, $sformatf("%s: window still open", what));
    check(window_old != 0 && window_new != 0, $sformatf(
          "%s: %0d old and %0d new answers inside the window", what, window_old, window_new));
    $display("%s: %0d old and %0d new answers inside the window", what, window_old, window_new);
  endtask

  task automatic guard_phase_run();
    int unsigned first;
    int unsigned second;
    first = nh_pool[0];
    second = nh_pool[1];
    for (int lane = 0; lane < LANES; lane++) begin
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        guard_shadow[lane][bucket] =
            read_lane_bucket(lane, {GROUP_W'(GUARD_GROUP), BUCKET_W'(bucket)});
      end
    end
    guard_live = 1'b0;
    guard_member = '0;
    window_open = 1'b0;
    guard_results = 0;
    guard_phase = 1'b1;
    offer_percent = 100;
    ready_percent = 100;
    wait_cycles(GUARD_GAP);

    // The second add finds the first member's buckets left in the group
    guard_command(OP_ECMP_ADD, first, 1'b1, "add to an empty group");
    guard_command(OP_ECMP_REMOVE, first, 1'b0, "remove the last member");
    guard_command(OP_ECMP_ADD, second, 1'b1, "add over stale buckets");
    guard_command(OP_ECMP_REMOVE, second, 1'b0, "remove the last member again");

    offer_percent = 0;
    wait_cycles(2 * RESULT_QUEUE_DEPTH + 20);
    guard_phase = 1'b0;
    check(guard_results > 8 * GUARD_GAP, $sformatf("%0d guard group results", guard_results));
    $display("guard group: %0d results checked", guard_results);
  endtask

  task automatic drain_all();
    offer_percent = 0;
    ready_percent = 100;
    stall[0] = 1'b0;
    stall[1] = 1'b0;
    wait_cycles(2 * RESULT_QUEUE_DEPTH + 20);
    for (int lane = 0; lane < LANES; lane++) begin
      check(expected[lane].size() == 0, $sformatf("lane %0d results left", lane));
      $display("lane %0d: %0d tokens, %0d results", lane, sent_count[lane], taken_count[lane]);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    last_progress = 0;
    offer_percent = 0;
    ready_percent = 100;
    stall[0] = 1'b0;
    stall[1] = 1'b0;
    acl_random = 1'b0;
    guard_phase = 1'b0;
    window_open = 1'b0;
    guard_live = 1'b0;
    guard_member = '0;
    guard_live_new = 1'b0;
    guard_member_new = '0;
    window_old = 0;
    window_new = 0;
    guard_results = 0;
    cmd_if.cmd_valid = 1'b0;
    cmd_if.cmd_data = '0;
    cmd_if.cpl_ready = 1'b1;
    foreach (group_live[group]) begin
      group_live[group] = 1'b0;
    end
    wait_cycles(5);
    rst <= 1'b0;
    wait_cycles(5);

    $display("phase 1: table load");
    for (int unsigned index = 0; index < NH_USED; index++) begin
      nh_pool[index] = (index == 0) ?
          0 : ((index == 1) ? NEXT_HOPS - 1 : $urandom_range(NEXT_HOPS - 1));
      write_next_hop(nh_pool[index], {$urandom, $urandom});
    end
    load_groups();

    $display("phase 2: full rate, sink always ready");
    offer_percent = 100;
    ready_percent = 100;
    wait_cycles(4000);
    drain_all();

    $display("phase 3: member guard, lookups through the group on both lanes every cycle");
    guard_phase_run();
    drain_all();

    $display("phase 4: ACL merge and random sink");
    acl_random = 1'b1;
    offer_percent = 90;
    ready_percent = 60;
    wait_cycles(6000);
    drain_all();

    $display("phase 5: long result stalls");
    for (int round = 0; round < 6; round++) begin
      offer_percent = 100;
      ready_percent = 20 + 15 * round;
      stall[round%2] = 1'b1;
      stall[1-round%2] = (round >= 4);
      wait_cycles(2000 + 500 * round);
      stall[0] = 1'b0;
      stall[1] = 1'b0;
      last_progress = cycle;
      wait_cycles(1500);
    end
    drain_all();

    $display("phase 6: reset under traffic");
    for (int round = 0; round < 3; round++) begin
      offer_percent = 95;
      ready_percent = 40 + 20 * round;
      wait_cycles(700 + 150 * round);
      @(posedge clk);
      rst <= 1'b1;
      wait_cycles(1 + 2 * round);
      rst <= 1'b0;
      // The update engine forgets the group members at reset
      foreach (group_live[group]) begin
        group_live[group] = 1'b0;
      end
      wait_cycles(1500);

      // Reload the groups with no token in flight, then resume
      offer_percent = 0;
      ready_percent = 100;
      wait_cycles(2 * RESULT_QUEUE_DEPTH + 20);
      load_groups();
      offer_percent = 95;
      wait_cycles(500);
    end
    drain_all();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    running = 1'b0;
  end

endmodule
