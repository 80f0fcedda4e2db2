// ECMP update engine testbench

module gr_nhop_upd_tb;
  import gr_pkg::*;
  import gr_ram_pkg::*;
  import gr_nhop_upd_model_pkg::*;

  localparam int unsigned TRACKED = 4;
  localparam int unsigned TRACKED_GROUP[TRACKED] = '{0, 1, 2, GROUPS - 1};
  localparam int unsigned POOL_SIZE = 192;
  localparam longint unsigned CYCLE_LIMIT = 12_000_000;
  localparam int unsigned RANDOM_COMMANDS = 4000;
  localparam int unsigned RESET_TRIALS = 8;
  localparam int unsigned ERROR_PRINTS = 40;

  // Table latencies, worked out from the geometry apart from the engine
  // The lane copies hold four buckets to a tile word and the control copy
  // RUN_BANKS to a row. Every copy shares the larger write latency.
  localparam int unsigned BKT_WR_LAT = max_lat(
      ram_pack_lat(NH_W, GROUPS * BUCKETS / 4, 4), ram_sp_lat(NH_W, GROUPS * BUCKETS / RUN_BANKS)
  );
  localparam int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS);
  localparam int unsigned COUNT_LAT = ram_sp_lat(BUCKET_W + 1, GROUPS);
  localparam int unsigned SLOT_LAT = ram_1r1w_lat(BUCKET_W, BUCKETS);

  // Cycles from acceptance to completion valid
  // Each bound is the single-cycle figure plus the cycles that the longer
  // count read, row read, slot read and wait for the bucket writes add.
  localparam int unsigned EXTRA_COUNT = COUNT_LAT - 1;
  localparam int unsigned EXTRA_ROW = BKT_WR_LAT - 1;
  localparam int unsigned EXTRA_LAND = BKT_WR_LAT - 1;
  localparam int unsigned BOUND_NH_WRITE = 2 + ((NH_WR_LAT > 2) ? NH_WR_LAT - 2 : 0);
  localparam int unsigned BOUND_BUCKET = BUCKETS + 8 + EXTRA_COUNT + EXTRA_ROW;
  localparam int unsigned BOUND_ADD =
      3 * BUCKETS + 11 + EXTRA_COUNT + EXTRA_ROW + EXTRA_LAND + 2 * (SLOT_LAT - 1);
  localparam int unsigned BOUND_REMOVE =
      2 * BUCKETS + 10 + EXTRA_COUNT + EXTRA_ROW + EXTRA_LAND + SLOT_LAT - 1;
  localparam int unsigned BOUND_OTHER = 1;
  localparam int unsigned INIT_CYCLES_MAX = GROUPS + 8;

  logic clk;
  logic rst;

  gr_cmd_if cmd_if ();
  gr_nhop_wr_if wr_if ();
  gr_csr_if csr_if ();

  gr_nhop_upd #(
      .BKT_WR_LAT(BKT_WR_LAT),
      .NH_WR_LAT (NH_WR_LAT)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cmd(cmd_if.engine),
      .wr (wr_if.upd),
      .csr(csr_if.nhop)
  );

  gr_nhop_upd_tables #(
      .BKT_WR_LAT(BKT_WR_LAT),
      .NH_WR_LAT (NH_WR_LAT)
  ) u_tables (
      .clk(clk),
      .wr (wr_if.tables)
  );

  gr_nhop_upd_model             model;

  longint unsigned              cycle;
  longint unsigned              reset_cycle;
  longint unsigned              accept_cycle;
  bit                           completion_seen;
  bit                           resync;
  cmd_t                         pending             [        $];
  group_buckets_t               snapshot;
  bit                           balanced            [  TRACKED];
  nh_index_t                    pool                [POOL_SIZE];
  cmd_t                         outbox              [        $];
  int unsigned                  offered;
  int unsigned                  accepted;
  int unsigned                  dropped;
  int unsigned                  gap;
  int unsigned                  ready_cycles;
  bit                           expect_first_accept;
  int unsigned                  passed;
  int unsigned                  failed;
  int unsigned                  errors_printed;
  int unsigned                  completions;
  int unsigned                  stall_percent;
  int unsigned                  gap_max;
  logic             [TAG_W-1:0] next_tag;
  int unsigned                  max_latency         [string];
  int unsigned                  outcome_seen        [string];
  int unsigned                  size_seen           [string];
  logic             [GROUPS-1:0] live_before;
  int unsigned                  guard_checks;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register block stand-in
  always_ff @(posedge clk) begin
    if (rst) begin
      csr_if.init_done <= 1'b0;
    end else begin
      csr_if.init_done <= csr_if.nhop_init_done;
    end
  end

  assign csr_if.hash_seed = '0;
  assign csr_if.hash_rotate = '0;
  assign csr_if.pool_init_done = 1'b1;
  assign csr_if.alloc_init_done = 1'b1;
  assign csr_if.node_used = '0;
  assign csr_if.run_used = '0;
  assign csr_if.limbo_used = '0;
  assign csr_if.epoch_inflight = '0;

  // Completion backpressure
  always_ff @(posedge clk) begin
    cmd_if.cpl_ready <= ($urandom_range(0, 99) >= stall_percent);
  end

  // Report a failed check
  function automatic void error(string message);
    if (errors_printed < ERROR_PRINTS) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
    errors_printed++;
  endfunction

  function automatic int unsigned tracked_index(int unsigned group);
    foreach (TRACKED_GROUP[index]) begin
      if (TRACKED_GROUP[index] == group) begin
        return index;
      end
    end
    return 0;
  endfunction

  function automatic bit is_ecmp(opcode_e opcode);
    return opcode inside {OP_ECMP_BUCKET, OP_ECMP_ADD, OP_ECMP_REMOVE, OP_ECMP_REPLACE};
  endfunction

  function automatic string opcode_name(opcode_e opcode);
    unique case (opcode)
      OP_NH_WRITE: return "nh_write";
      OP_ECMP_BUCKET: return "bucket";
      OP_ECMP_ADD: return "add";
      OP_ECMP_REMOVE: return "remove";
      OP_ECMP_REPLACE: return "replace";
      default: return "other";
    endcase
  endfunction

  function automatic int unsigned latency_bound(opcode_e opcode);
    unique case (opcode)
      OP_NH_WRITE: return BOUND_NH_WRITE;
      OP_ECMP_BUCKET: return BOUND_BUCKET;
      OP_ECMP_ADD: return BOUND_ADD;
      OP_ECMP_REMOVE, OP_ECMP_REPLACE: return BOUND_REMOVE;
      default: return BOUND_OTHER;
    endcase
  endfunction

  // Member count bins for the summary
  function automatic string size_bin(int unsigned members);
    if (members < 2) begin
      return $sformatf("%0d", members);
    end else if (members < 8) begin
      return "2-7";
    end else if (members < 32) begin
      return "8-31";
    end else if (members < BUCKETS) begin
      return "32-127";
    end
    return "128";
  endfunction

  // Read a group from the control copy
  function automatic group_buckets_t read_group(int unsigned group);
    group_buckets_t values;
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      values[bucket] = u_tables.bucket_control[group*BUCKETS+bucket];
    end
    return values;
  endfunction

  // Share of every distinct next hop in a bucket image
  function automatic void shares_of(group_buckets_t values, ref int unsigned shares[nh_index_t]);
    shares.delete();
    foreach (values[bucket]) begin
      if (shares.exists(values[bucket])) begin
        shares[values[bucket]]++;
      end else begin
        shares[values[bucket]] = 1;
      end
    end
  endfunction

  function automatic bit share_rule_holds(group_buckets_t values);
    int unsigned shares[nh_index_t];
    int unsigned low;
    int unsigned high;
    shares_of(values, shares);
    low  = BUCKETS;
    high = 0;
    foreach (shares[nh]) begin
      low  = (shares[nh] < low) ? shares[nh] : low;
      high = (shares[nh] > high) ? shares[nh] : high;
    end
    return high <= low + 1;
  endfunction

  // Check which buckets a command was allowed to move
  function automatic bit moves_allowed(cmd_t command, outcome_t outcome, int unsigned count_before,
                                       group_buckets_t after);
    bit ok;
    int unsigned gained;
    ok = 1'b1;
    gained = 0;
    if (outcome.code != ERR_NONE || outcome.no_change) begin
      return after == snapshot;
    end
    unique case (command.opcode)
      OP_ECMP_ADD: begin
        foreach (after[bucket]) begin
          if (count_before == 0) begin
            ok &= (after[bucket] == command.member);
          end else if (after[bucket] != snapshot[bucket]) begin
            ok &= (after[bucket] == command.member);
          end
          gained += (after[bucket] == command.member) ? 1 : 0;
        end
        if (count_before != 0) begin
          ok &= (gained == BUCKETS / (count_before + 1));
        end
      end
      OP_ECMP_REMOVE: begin
        foreach (after[bucket]) begin
          if (count_before > 1) begin
            ok &= (after[bucket] != command.member);
          end
          if (after[bucket] != snapshot[bucket]) begin
            ok &= (count_before > 1) && (snapshot[bucket] == command.member);
          end
        end
      end
      OP_ECMP_REPLACE: begin
        foreach (after[bucket]) begin
          if (snapshot[bucket] == command.member) begin
            ok &= (after[bucket] == command.member_new);
          end else begin
            ok &= (after[bucket] == snapshot[bucket]);
          end
        end
      end
      default: begin
        foreach (after[bucket]) begin
          if (count_before == 0 || bucket == int'(command.bucket)) begin
            ok &= (after[bucket] == command.nh_index);
          end else begin
            ok &= (after[bucket] == snapshot[bucket]);
          end
        end
      end
    endcase
    return ok;
  endfunction

  // Compare one completion and the tables against the model
  task automatic complete(cpl_t completion);
    cmd_t                        command;
    outcome_t                    outcome;
    group_buckets_t              after;
    int unsigned                 count_before;
    int unsigned                 slot;
    int unsigned                 mismatches;
    bit                          ok;
    logic           [BUCKET_W:0] dut_count;
    string                       name;
    string                       outcome_name;
    string                       size_name;

    command = pending.pop_front();
    name = opcode_name(command.opcode);
    slot = tracked_index(int'(command.group));
    count_before = model.member_count[command.group];
    outcome = model.execute(command);
    ok = 1'b1;

    if (completion.tag !== command.tag || completion.opcode !== command.opcode
        || completion.code !== outcome.code || completion.no_change !== outcome.no_change
        || completion.level !== '0 || completion.data !== '0 || completion.reserved !== '0) begin
      error($sformatf(
            "%s tag %0h: completion code %0d no_change %0b, expected %0d %0b",
            name,
            command.tag,
            completion.code,
            completion.no_change,
            outcome.code,
            outcome.no_change
            ));
      ok = 1'b0;
    end
    outcome_name =
        $sformatf("%s/%s%s", name, outcome.code.name(), outcome.no_change ? "/same" : "");
    if (outcome_seen.exists(outcome_name)) begin
      outcome_seen[outcome_name] = outcome_seen[outcome_name] + 1;
    end else begin
      outcome_seen[outcome_name] = 1;
    end

    if (is_ecmp(command.opcode)) begin
      size_name = $sformatf("%s/%s", name, size_bin(count_before));
      if (size_seen.exists(size_name)) begin
        size_seen[size_name] = size_seen[size_name] + 1;
      end else begin
        size_seen[size_name] = 1;
      end
      after = read_group(int'(command.group));
      mismatches = 0;
      foreach (after[bucket]) begin
        mismatches += (after[bucket] !== model.buckets[command.group][bucket]) ? 1 : 0;
        if (u_tables.bucket_lane0[command.group*BUCKETS+bucket] !== after[bucket]
            || u_tables.bucket_lane1[command.group*BUCKETS+bucket] !== after[bucket]) begin
          mismatches++;
        end
      end
      if (mismatches != 0) begin
        error($sformatf("%s group %0d: %0d bucket mismatches", name, command.group, mismatches));
        ok = 1'b0;
      end

      dut_count = u_dut.u_count_ram.g_flops.mem[command.group];
      if (int'(dut_count) != model.member_count[command.group]) begin
        error($sformatf(
              "%s group %0d: count %0d, expected %0d",
              name,
              command.group,
              dut_count,
              model.member_count[command.group]
              ));
        ok = 1'b0;
      end

      foreach (TRACKED_GROUP[index]) begin
        if (wr_if.group_live[TRACKED_GROUP[index]] != (model.member_count[TRACKED_GROUP[index]] != 0)) begin
          error($sformatf(
                "%s: group_live[%0d] is %0b",
                name,
                TRACKED_GROUP[index],
                wr_if.group_live[TRACKED_GROUP[index]]
                ));
          ok = 1'b0;
        end
      end
      if ($countones(wr_if.group_live) > TRACKED) begin
        error($sformatf("%s: group_live set outside the tested groups", name));
        ok = 1'b0;
      end

      if (!moves_allowed(command, outcome, count_before, after)) begin
        error($sformatf(
              "%s group %0d member %0h: buckets moved outside the rule",
              name,
              command.group,
              command.member
              ));
        ok = 1'b0;
      end

      // Track groups built only by member commands
      if (outcome.code == ERR_NONE && !outcome.no_change) begin
        if (count_before == 0) begin
          balanced[slot] = 1'b1;
        end else if (command.opcode == OP_ECMP_BUCKET) begin
          balanced[slot] = 1'b0;
        end
      end
      if (balanced[slot] && model.member_count[command.group] != 0 && !share_rule_holds(
              after
          )) begin
        error($sformatf("%s group %0d: shares differ by more than one bucket", name, command.group
              ));
        ok = 1'b0;
      end
    end else if (command.opcode == OP_NH_WRITE) begin
      // The write may land at the end of the completion's first cycle
      if ((u_tables.nh_lane0[command.nh_index] !== command.nh_data
           || u_tables.nh_lane1[command.nh_index] !== command.nh_data)
          && !(u_tables.nh_land.valid && u_tables.nh_land.addr == command.nh_index
               && u_tables.nh_land.data == command.nh_data)) begin
        error($sformatf("nh_write %0h: lane copies not written", command.nh_index));
        ok = 1'b0;
      end
    end

    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    completions++;
  endtask

  // Watch handshakes, writes and completions
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      error("cycle limit reached");
      failed++;
      finish();
    end

    if (rst) begin
      if (cmd_if.cmd_ready || cmd_if.cpl_valid) begin
        error("handshake offered during reset");
        failed++;
      end
      dropped += pending.size();
      ready_cycles = 0;
      pending.delete();
      completion_seen <= 1'b0;
      resync <= 1'b1;
      reset_cycle <= cycle;
      live_before <= wr_if.group_live;
    end else begin
      // Restart the model from the tables as the reset left them
      if (resync) begin
        model.reset();
        foreach (TRACKED_GROUP[index]) begin
          model.load_group(TRACKED_GROUP[index], read_group(TRACKED_GROUP[index]));
          balanced[index] = 1'b0;
        end
        resync <= 1'b0;
      end

      // Stay quiet until the sweep is done
      if (!csr_if.nhop_init_done) begin
        if (cmd_if.cmd_ready || cmd_if.cpl_valid || wr_if.bkt_we || wr_if.nh_we || wr_if.bkt_re
            || wr_if.group_live != '0) begin
          error("activity during initialization");
          failed++;
        end
        if (cycle - reset_cycle > longint'(INIT_CYCLES_MAX)) begin
          error("initialization sweep did not finish");
          failed++;
          finish();
        end
      end

      // Table writes belong to the command in flight
      if (wr_if.bkt_we && (pending.size() == 0 || !is_ecmp(
              pending[0].opcode
          ) || wr_if.bkt_addr[BUCKET_AW-1:BUCKET_W] != pending[0].group || cmd_if.cpl_valid)) begin
        error($sformatf("stray bucket write to %0h", wr_if.bkt_addr));
        failed++;
      end
      if (wr_if.nh_we && (pending.size() == 0 || pending[0].opcode != OP_NH_WRITE
          || wr_if.nh_addr != pending[0].nh_index || cmd_if.cpl_valid)) begin
        error($sformatf("stray next-hop write to %0h", wr_if.nh_addr));
        failed++;
      end
      // A guard changes only once its group's bucket writes are in the arrays
      if (wr_if.group_live != live_before) begin
        foreach (TRACKED_GROUP[index]) begin
          if (wr_if.group_live[TRACKED_GROUP[index]] != live_before[TRACKED_GROUP[index]]) begin
            guard_checks++;
            if (u_tables.bucket_writes_pending(TRACKED_GROUP[index]) != 0) begin
              error($sformatf(
                    "group_live[%0d] changed with %0d bucket writes still on their way",
                    TRACKED_GROUP[index],
                    u_tables.bucket_writes_pending(TRACKED_GROUP[index])
                    ));
              failed++;
            end
          end
        end
      end
      live_before <= wr_if.group_live;

      // A completion waits for the last table write to land
      if (cmd_if.cpl_valid && u_tables.writes_after_now() != 0) begin
        error("completion offered before the last table write landed");
        failed++;
      end

      if (u_tables.port_conflicts != 0) begin
        error("control copy read and written in one cycle");
        failed++;
        finish();
      end

      // Completion time and hang detection
      if (pending.size() != 0 && !completion_seen) begin
        if (cmd_if.cpl_valid) begin
          string name;
          int unsigned latency;
          name = opcode_name(pending[0].opcode);
          latency = int'(cycle - accept_cycle);
          completion_seen <= 1'b1;
          if (!max_latency.exists(name) || latency > max_latency[name]) begin
            max_latency[name] = latency;
          end
          if (latency > latency_bound(pending[0].opcode)) begin
            error($sformatf(
                  "%s took %0d cycles, bound %0d", name, latency, latency_bound(pending[0].opcode)
                  ));
            failed++;
          end
        end else if (cycle - accept_cycle > longint'(BOUND_ADD) + 1) begin
          error("completion missing");
          failed++;
          finish();
        end
      end else if (cmd_if.cpl_valid && pending.size() == 0) begin
        error("completion without a command");
        failed++;
      end

      if (cmd_if.cpl_valid && cmd_if.cpl_ready && pending.size() != 0) begin
        complete(cmd_if.cpl_data);
        completion_seen <= 1'b0;
      end

      if (cmd_if.cmd_ready) begin
        ready_cycles++;
      end
      if (cmd_if.cmd_valid && cmd_if.cmd_ready) begin
        if (expect_first_accept && ready_cycles != 1) begin
          error("command after reset not accepted in the first ready cycle");
          failed++;
        end
        expect_first_accept = 1'b0;
        accepted++;
        pending.push_back(cmd_if.cmd_data);
        accept_cycle <= cycle;
        snapshot = read_group(int'(cmd_if.cmd_data.group));
      end
    end
  end

  // Command source, the only driver of the command port
  always @(posedge clk) begin
    if (cmd_if.cmd_valid && cmd_if.cmd_ready && !rst) begin
      void'(outbox.pop_front());
      gap = $urandom_range(0, gap_max);
    end else if (gap != 0) begin
      gap--;
    end
    if (gap == 0 && outbox.size() != 0) begin
      cmd_if.cmd_valid <= 1'b1;
      cmd_if.cmd_data  <= outbox[0];
    end else begin
      cmd_if.cmd_valid <= 1'b0;
      cmd_if.cmd_data  <= random_command_bits();
    end
  end

  // Random bits for the fields a command does not use
  function automatic cmd_t random_command_bits();
    logic [$bits(cmd_t)-1:0] raw;
    for (int unsigned bit_pos = 0; bit_pos < $bits(cmd_t); bit_pos++) begin
      raw[bit_pos] = 1'($urandom);
    end
    return cmd_t'(raw);
  endfunction

  function automatic cmd_t make_command(opcode_e opcode, int unsigned group, nh_index_t member,
                                        nh_index_t member_new);
    cmd_t command;
    command = random_command_bits();
    command.opcode = opcode;
    command.tag = next_tag;
    command.group = GROUP_W'(group);
    command.member = member;
    command.member_new = member_new;
    command.nh_index = member;
    next_tag++;
    return command;
  endfunction

  function automatic nh_index_t pick_member(int unsigned group);
    nh_index_t   list  [$];
    int unsigned shares[$];
    if (model.member_count[group] == 0) begin
      return pool[$urandom_range(0, POOL_SIZE-1)];
    end
    model.members(group, list, shares);
    return list[$urandom_range(0, list.size()-1)];
  endfunction

  function automatic nh_index_t pick_other();
    return pool[$urandom_range(0, POOL_SIZE-1)];
  endfunction

  // Draw a command from the current model state
  function automatic cmd_t random_command();
    int unsigned group;
    int unsigned choice;
    cmd_t command;
    group  = TRACKED_GROUP[$urandom_range(0, TRACKED-1)];
    choice = $urandom_range(0, 99);
    if (choice < 36) begin
      command = make_command(OP_ECMP_ADD, group,
                             ($urandom_range(0, 99) < 12) ? pick_member(group) : pick_other(), '0);
    end else if (choice < 60) begin
      command = make_command(
          OP_ECMP_REMOVE,
          group,
          ($urandom_range(
              0, 99
          ) < 80) ? pick_member(
              group
          ) : pick_other(),
          '0
      );
    end else if (choice < 74) begin
      command = make_command(
          OP_ECMP_REPLACE,
          group,
          ($urandom_range(
              0, 99
          ) < 85) ? pick_member(
              group
          ) : pick_other(),
          ($urandom_range(
              0, 99
          ) < 20) ? pick_member(
              group) : pick_other()
      );
    end else if (choice < 88) begin
      command = make_command(
          OP_ECMP_BUCKET,
          group,
          ($urandom_range(
              0, 99
          ) < 50) ? pick_member(
              group
          ) : pick_other(),
          '0
      );
    end else if (choice < 96) begin
      command = make_command(OP_NH_WRITE, group, NH_W'($urandom), '0);
    end else begin
      opcode_e other[4] = '{OP_ROUTE_ADD, OP_BARRIER, OP_ACL_INSERT, opcode_e'(8'hff)};
      command = make_command(other[$urandom_range(0, 3)], group, pick_other(), '0);
    end
    return command;
  endfunction

  // Queue one command and wait until it is accepted
  task automatic send(cmd_t command);
    int unsigned target;
    outbox.push_back(command);
    offered++;
    target = offered;
    while (accepted < target) begin
      @(posedge clk);
    end
  endtask

  task automatic drain();
    while (outbox.size() != 0 || pending.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  task automatic progress(string phase);
    $display("[%0d] %s: %0d commands, %0d passed, %0d failed", cycle, phase, completions, passed,
             failed);
  endtask

  // Hold reset, then offer a command that waits for the first accepting cycle
  task automatic reset_then_command(int unsigned width, cmd_t command);
    longint unsigned release_cycle;
    rst <= 1'b1;
    repeat (width) @(posedge clk);
    rst <= 1'b0;
    release_cycle = cycle;
    expect_first_accept = 1'b1;
    send(command);
    if (cycle - release_cycle < longint'(GROUPS)) begin
      error($sformatf("command accepted %0d cycles after reset", cycle - release_cycle));
      failed++;
    end
  endtask

  task automatic finish();
    if (accepted != completions + dropped || outbox.size() != 0) begin
      error($sformatf(
            "%0d commands accepted, %0d completed, %0d dropped by reset, %0d not sent",
            accepted,
            completions,
            dropped,
            outbox.size()
            ));
      failed++;
    end
    $display("table latencies: bucket write %0d, next-hop write %0d, count %0d, slot %0d",
             BKT_WR_LAT, NH_WR_LAT, COUNT_LAT, SLOT_LAT);
    $display("guard changes checked against bucket writes in flight: %0d", guard_checks);
    if (guard_checks == 0) begin
      error("no guard change was checked");
      failed++;
    end
    foreach (max_latency[name]) begin
      $display("latency %-8s max %0d cycles", name, max_latency[name]);
    end
    foreach (size_seen[name]) begin
      $display("members before %-20s %0d", name, size_seen[name]);
    end
    foreach (outcome_seen[name]) begin
      $display("outcome %-28s %0d", name, outcome_seen[name]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  endtask

  // Directed and random phases
  initial begin
    model = new();
    cycle = 0;
    passed = 0;
    failed = 0;
    errors_printed = 0;
    completions = 0;
    next_tag = '0;
    stall_percent = 0;
    gap_max = 0;
    resync = 1'b1;
    completion_seen = 1'b0;
    live_before = '0;
    guard_checks = 0;
    foreach (balanced[index]) begin
      balanced[index] = 1'b0;
    end
    foreach (pool[index]) begin
      pool[index] = NH_W'($urandom);
    end
    offered = 0;
    accepted = 0;
    dropped = 0;
    gap = 0;
    ready_cycles = 0;
    expect_first_accept = 1'b0;
    rst = 1'b1;
    repeat (3) @(posedge clk);

    // First command in the first cycle after the sweep
    reset_then_command(1, make_command(OP_ECMP_REMOVE, 0, pool[0], '0));
    drain();

    // Directed sequence on group 0
    send(make_command(OP_ECMP_REPLACE, 0, pool[0], pool[1]));
    send(make_command(OP_ECMP_BUCKET, 0, pool[2], '0));
    send(make_command(OP_ECMP_REMOVE, 0, pool[2], '0));
    send(make_command(OP_ECMP_ADD, 0, pool[3], '0));
    send(make_command(OP_ECMP_ADD, 0, pool[3], '0));
    for (int unsigned index = 4; index < 9; index++) begin
      send(make_command(OP_ECMP_ADD, 0, pool[index], '0));
    end
    send(make_command(OP_ECMP_REPLACE, 0, pool[4], pool[5]));
    send(make_command(OP_ECMP_REPLACE, 0, pool[4], pool[4]));
    send(make_command(OP_ECMP_REPLACE, 0, pool[9], pool[10]));
    send(make_command(OP_ECMP_REPLACE, 0, pool[4], pool[11]));
    send(make_command(OP_ECMP_REMOVE, 0, pool[4], '0));
    send(make_command(OP_ECMP_BUCKET, 0, pool[12], '0));
    send(make_command(OP_NH_WRITE, 0, pool[12], '0));
    send(make_command(OP_BARRIER, 0, pool[12], '0));
    for (int unsigned index = 3; index < 13; index++) begin
      send(make_command(OP_ECMP_REMOVE, 0, pool[index], '0));
    end
    drain();
    progress("directed");

    // Fill group 1 to 128 members, then empty it
    stall_percent = 20;
    for (int unsigned index = 0; index < BUCKETS + 1; index++) begin
      send(make_command(OP_ECMP_ADD, 1, pool[index], '0));
    end
    send(make_command(OP_ECMP_ADD, 1, pool[7], '0));
    send(make_command(OP_ECMP_REPLACE, 1, pool[7], pool[BUCKETS+5]));
    send(make_command(OP_ECMP_REPLACE, 1, pool[8], pool[9]));
    for (int unsigned index = 0; index < BUCKETS + 6; index++) begin
      send(make_command(OP_ECMP_REMOVE, 1, pool[index], '0));
    end
    drain();
    progress("full group");

    // Random traffic with rising backpressure
    for (int unsigned count = 0; count < RANDOM_COMMANDS; count++) begin
      stall_percent = (count / 1000) * 25;
      gap_max = (count % 3 == 0) ? 4 : 0;
      send(random_command());
      if (count % 500 == 499) begin
        progress("random");
      end
    end
    drain();
    progress("random");

    // Reset in mid-command, then a command in the first accepting cycle
    stall_percent = 30;
    gap_max = 0;
    for (int unsigned trial = 0; trial < RESET_TRIALS; trial++) begin
      int unsigned group;
      int unsigned delay;
      for (int unsigned count = 0; count < 60; count++) begin
        send(random_command());
      end
      drain();
      group = TRACKED_GROUP[trial%TRACKED];
      send(make_command(OP_ECMP_ADD, group, pick_member(group), '0));
      send(make_command(OP_ECMP_ADD, group, pool[$urandom_range(0, POOL_SIZE-1)], '0));
      delay = $urandom_range(1, BOUND_ADD);
      repeat (delay) @(posedge clk);
      reset_then_command($urandom_range(1, 3), make_command(
                         OP_ECMP_ADD, group, pool[$urandom_range(0, POOL_SIZE-1)], '0));
      progress($sformatf("reset after %0d cycles", delay));
    end

    // Reset while a command is offered to an idle engine
    drain();
    outbox.push_back(make_command(OP_ECMP_ADD, 0, pool[20], '0));
    offered++;
    reset_then_command(2, make_command(OP_ECMP_ADD, 1, pool[21], '0));
    drain();
    progress("reset while idle");

    // Reset while a completion waits on backpressure
    stall_percent = 100;
    outbox.push_back(make_command(OP_ECMP_ADD, 1, pool[22], '0));
    offered++;
    while (!cmd_if.cpl_valid) begin
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
    stall_percent = 30;
    reset_then_command(1, make_command(OP_ECMP_REMOVE, 1, pool[21], '0));
    drain();
    progress("reset with a completion waiting");

    // Reset during the initialization sweep
    rst <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    repeat (GROUPS / 3) @(posedge clk);
    reset_then_command(2, make_command(OP_ECMP_BUCKET, 2, pool[1], '0));
    for (int unsigned count = 0; count < 200; count++) begin
      send(random_command());
    end
    drain();
    progress("reset in sweep");

    finish();
  end

endmodule
