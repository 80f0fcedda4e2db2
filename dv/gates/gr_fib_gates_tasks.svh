// Gate-level register, command and key tasks

  // Register read
  task automatic read_register(input logic [11:0] address, output logic [31:0] value,
                               output logic [1:0] response);
    int unsigned wait_cycles;
    araddr = address;
    arvalid = 1'b1;
    wait_cycles = 0;
    do begin
      step();
      wait_cycles++;
    end while (!ar_fire && wait_cycles < RESULT_LIMIT);
    arvalid = 1'b0;
    while (!r_fire && wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
    end
    if (!r_fire) begin
      fail($sformatf("no answer to the read of 0x%03h", address));
    end
    value = rdata_seen;
    response = rresp_seen;
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] value;
    logic [ 1:0] response;
    read_register(address, value, response);
    checks++;
    if (value !== expected || response !== 2'b00) begin
      fail($sformatf(
           "register 0x%03h read %h resp %0d, expected %h OKAY", address, value, response, expected
           ));
    end else begin
      $display("gates: register 0x%03h reads %h", address, value);
    end
  endtask

  // Register write with all byte strobes
  task automatic write_register(input logic [11:0] address, input logic [31:0] value);
    write_expect(address, value, 2'b00);
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] value,
                              input logic [1:0] expected);
    write_strobed(address, value, 4'hF, expected);
  endtask

  // Register write with its own byte strobes
  task automatic write_strobed(input logic [11:0] address, input logic [31:0] value,
                               input logic [3:0] strobe, input logic [1:0] expected);
    int unsigned wait_cycles;
    logic address_done;
    logic data_done;
    logic response_done;
    awaddr = address;
    awvalid = 1'b1;
    wdata = value;
    wstrb = strobe;
    wvalid = 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    response_done = 1'b0;
    wait_cycles = 0;
    while (!response_done && wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
      if (aw_fire) begin
        address_done = 1'b1;
        awvalid = 1'b0;
      end
      if (w_fire) begin
        data_done = 1'b1;
        wvalid = 1'b0;
      end
      if (b_fire) begin
        response_done = 1'b1;
      end
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    checks++;
    if (!response_done || !address_done || !data_done || bresp_seen !== expected) begin
      fail($sformatf("write of 0x%03h: response %0b resp %0d", address, response_done, bresp_seen));
    end
  endtask

  // Step through the cycles in which the reset tree holds the ports closed
  task automatic step_closed(input string what);
    closed_cycles = RESET_STAGES;
    for (int cycle = 0; cycle < RESET_STAGES; cycle++) begin
      step();
      checks++;
      if (key_fire[0] || key_fire[1] || res_fire[0] || res_fire[1] || cmd_fire || cpl_fire ||
          aw_fire || w_fire || b_fire || ar_fire || r_fire) begin
        fail($sformatf(
             "%s: transfer in cycle %0d after reset: keys %b %b, results %b %b, command %b, completion %b, AXI4-Lite %b%b%b%b%b",
             what, cycle, key_fire[0], key_fire[1], res_fire[0], res_fire[1], cmd_fire, cpl_fire,
             aw_fire, w_fire, b_fire, ar_fire, r_fire));
      end
    end
  endtask

  // Step through the closed cycles and expect only the register read in the next one
  task automatic expect_read_at_open(input string what);
    step_closed(what);
    step();
    checks++;
    if (key_fire[0] || key_fire[1] || cmd_fire || !ar_fire) begin
      fail($sformatf(
           "cycle %0d after reset: keys %b %b, command %b taken, read %b taken",
           RESET_STAGES,
           key_fire[0],
           key_fire[1],
           cmd_fire,
           ar_fire
           ));
    end
  endtask

  // Send one command of up to four beats and check its completion
  // The expected completion bits above the code are given in upper.
  task automatic send_command(input logic [511:0] beats, input int count, input logic [15:0] tag,
                              input logic [7:0] code, input logic [95:0] upper);
    int unsigned wait_cycles;
    logic [7:0] opcode;
    opcode = beats[7:0];
    beats[23:8] = tag;
    wait_cycles = 0;
    completion_wanted = 1'b1;
    for (int beat = 0; beat < count; beat++) begin
      cmd_tdata  = beats[128*beat+:128];
      cmd_tlast  = (beat == count - 1);
      cmd_tvalid = 1'b1;
      do begin
        step();
        wait_cycles++;
      end while (!cmd_fire && wait_cycles < INIT_LIMIT);
    end
    cmd_tvalid = 1'b0;
    cmd_tlast  = 1'b0;
    while (!cpl_fire && wait_cycles < INIT_LIMIT) begin
      step();
      wait_cycles++;
    end
    completion_wanted = 1'b0;
    irq_status[1] = 1'b1;
    if (code != 0) begin
      irq_status[0] = 1'b1;
      error_log = {tag, opcode, code};
      if (error_count != 32'hFFFF_FFFF) begin
        error_count++;
      end
    end
    checks++;
    if (!cpl_fire) begin
      fail($sformatf("no completion for opcode %02h tag %0d", opcode, tag));
    end else if (cpl_seen[15:0] !== tag || cpl_seen[23:16] !== opcode ||
                 cpl_seen[31:24] !== code || cpl_seen[127:32] !== upper) begin
      fail($sformatf(
           "completion %h for opcode %02h tag %0d, expected code %0d upper %h",
           cpl_seen,
           opcode,
           tag,
           code,
           upper
           ));
    end
  endtask

  // Route add, and the route delete with its covering route found here
  task automatic add_route(input int route, input logic [15:0] tag);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = 8'h01;
    beats[41:32] = 10'(route_vrf[route]);
    beats[42] = route_family[route][0];
    beats[50:43] = 8'(route_len[route]);
    beats[51] = route_ecmp[route];
    beats[67:52] = 16'(route_target[route]);
    beats[159:128] = route_prefix[route];
    send_command(beats, 2, tag, 8'd0, '0);
    route_live[route] = 1'b1;
  endtask

  // Write the next hops, then the first routes behind a barrier
  task automatic install_table(input logic [15:0] hop_tag, input logic [15:0] barrier_tag,
                               input logic [15:0] route_tag);
    logic [511:0] beats;
    for (int index = 0; index < NEXT_HOPS; index++) begin
      beats = '0;
      beats[7:0] = 8'h10;
      beats[47:32] = 16'(index);
      beats[191:128] = 64'(nh_data[index]);
      send_command(beats, 2, hop_tag + 16'(index), 8'd0, '0);
    end
    beats = '0;
    beats[7:0] = 8'h20;
    send_command(beats, 1, barrier_tag, 8'd0, '0);
    for (int route = 0; route < FIRST_ROUTES; route++) begin
      add_route(route, route_tag + 16'(route));
    end
  endtask

  task automatic delete_route(input int route, input logic [15:0] tag);
    logic [511:0] beats;
    int covering;
    int unsigned width;
    logic reachable;
    width = route_family[route] ? ADDR_W : V4_ADDR_W;
    covering =
        longest_route(route_vrf[route], route_family[route], route_prefix[route], route_len[route]);

    // Expect no change unless some address still reaches the route
    reachable = 1'b0;
    for (int address = 0; address < (1 << width); address++) begin
      if (longest_route(route_vrf[route], route_family[route], address, ADDR_W + 1) == route) begin
        reachable = 1'b1;
      end
    end

    beats = '0;
    beats[7:0] = 8'h02;
    beats[41:32] = 10'(route_vrf[route]);
    beats[42] = route_family[route][0];
    beats[50:43] = 8'(route_len[route]);
    if (covering >= 0) begin
      beats[51] = route_ecmp[covering];
      beats[67:52] = 16'(route_target[covering]);
      beats[75:68] = 8'(route_len[covering]);
    end
    beats[159:128] = route_prefix[route];
    if (reachable) begin
      $display("gates: delete route %0d, covered by route %0d", route, covering);
    end else begin
      $display("gates: delete route %0d, no change expected", route);
    end
    send_command(beats, 2, tag, 8'd0, {95'd0, !reachable});
    route_live[route] = 1'b0;
  endtask

  // ECMP member commands
  task automatic member_command(input logic [7:0] opcode, input int unsigned group,
                                input int unsigned member, input logic [15:0] tag);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = opcode;
    beats[43:32] = 12'(group);
    beats[59:44] = 16'(member);
    send_command(beats, 1, tag, 8'd0, '0);
    if (opcode == 8'h12) begin
      model_member_add(group, member);
    end else begin
      model_member_remove(group, member);
    end
    $display("gates: group %0d buckets %0d %0d %0d %0d", group, group_bucket[group][0],
             group_bucket[group][1], group_bucket[group][2], group_bucket[group][3]);
  endtask

  // Register read with its expected response
  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response);
    logic [31:0] value;
    logic [ 1:0] response;
    read_register(address, value, response);
    checks++;
    if (value !== expected || response !== expected_response) begin
      fail($sformatf(
           "register 0x%03h read %h resp %0d, expected %h resp %0d",
           address,
           value,
           response,
           expected,
           expected_response
           ));
    end else begin
      $display("gates: register 0x%03h reads %h resp %0d", address, value, response);
    end
  endtask

  // Check irq against the register copies two cycles after a change
  task automatic expect_irq();
    logic expected;
    repeat (2) step();
    expected = |(irq_status & irq_enable);
    checks++;
    if (irq_seen !== expected) begin
      fail($sformatf(
           "irq %b, expected %b with status %b and enable %b",
           irq_seen,
           expected,
           irq_status,
           irq_enable
           ));
    end
  endtask

  task automatic expect_error_registers();
    expect_register(ERR_COUNT, error_count);
    expect_register(ERR_LOG, error_log);
    expect_register(IRQ_STATUS, {30'd0, irq_status});
    expect_register(IRQ_ENABLE, {30'd0, irq_enable});
    expect_irq();
  endtask

  task automatic expect_error_log();
    expect_register(ERR_COUNT, error_count);
    expect_register(ERR_LOG, error_log);
  endtask

  // Write IRQ_STATUS or IRQ_ENABLE and follow it in the copies
  task automatic write_irq(input logic [11:0] address, input logic [1:0] value);
    write_register(address, {30'd0, value});
    if (address == IRQ_STATUS) begin
      irq_status = irq_status & ~value;
      expect_register(IRQ_STATUS, {30'd0, irq_status});
    end else begin
      irq_enable = value;
      expect_register(IRQ_ENABLE, {30'd0, irq_enable});
    end
    expect_irq();
  endtask

  // Command of one beat with only an opcode and a group or rule field
  task automatic short_command(input logic [7:0] opcode, input logic [63:0] fields, input int count,
                               input logic [15:0] tag, input logic [7:0] code,
                               input logic no_change);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = opcode;
    beats[95:32] = fields;
    send_command(beats, count, tag, code, {95'd0, no_change});
  endtask

  // Route add with a length and beat count of its own
  task automatic raw_route_add(input int unsigned family, input int unsigned length,
                               input int count, input logic [15:0] tag, input logic [7:0] code);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = 8'h01;
    beats[42] = family[0];
    beats[50:43] = 8'(length);
    beats[67:52] = 16'd1;
    send_command(beats, count, tag, code, '0);
  endtask

  // ECMP replace and bucket write, as the buckets must change
  task automatic replace_member(input int unsigned group, input int unsigned old_member,
                                input int unsigned new_member, input logic [15:0] tag,
                                input logic [7:0] code);
    short_command(8'h14, {20'd0, 16'(new_member), 16'(old_member), 12'(group)}, 1, tag, code, 1'b0);
    if (code == 0) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (group_bucket[group][bucket] == old_member) begin
          group_bucket[group][bucket] = new_member;
        end
      end
    end
    $display("gates: group %0d buckets %0d %0d %0d %0d", group, group_bucket[group][0],
             group_bucket[group][1], group_bucket[group][2], group_bucket[group][3]);
  endtask

  task automatic write_bucket(input int unsigned group, input int unsigned bucket,
                              input int unsigned member, input logic [15:0] tag);
    logic seen[NEXT_HOPS];
    short_command(8'h11, {29'd0, 16'(member), 7'(bucket), 12'(group)}, 1, tag, 8'd0, 1'b0);

    // Fill an empty group, else set one bucket and count the members
    if (group_members[group] == 0) begin
      for (int index = 0; index < BUCKETS; index++) begin
        group_bucket[group][index] = member;
      end
      group_members[group] = 1;
    end else begin
      group_bucket[group][bucket] = member;
      for (int index = 0; index < NEXT_HOPS; index++) begin
        seen[index] = 1'b0;
      end
      group_members[group] = 0;
      for (int index = 0; index < BUCKETS; index++) begin
        if (!seen[group_bucket[group][index]]) begin
          seen[group_bucket[group][index]] = 1'b1;
          group_members[group]++;
        end
      end
    end
    $display("gates: group %0d buckets %0d %0d %0d %0d, %0d members", group,
             group_bucket[group][0], group_bucket[group][1], group_bucket[group][2],
             group_bucket[group][3], group_members[group]);
  endtask

  // ACL rule of the first ACL phase
  function automatic acl_rule_t first_rule();
    acl_rule_t rule;
    rule = '0;
    rule.rank = 16'(RULE_RANK);
    rule.action = REDIRECT;
    rule.target = 16'(RULE_NEXT_HOP);
    rule.vrf = RULE_VRF[0];
    rule.src_prefix = 4'(RULE_SRC_PREFIX);
    rule.src_len = 8'(RULE_SRC_LEN);
    rule.sport_high = 16'd3;
    rule.dport_low = 16'(RULE_DPORT_LOW);
    rule.dport_high = 16'(RULE_DPORT_HIGH);
    rule.protocol = 8'(RULE_PROTOCOL);
    rule.dscp_any = 1'b1;
    rule.priority_any = 1'b1;
    return rule;
  endfunction

  // Rule with every field open, in a VRF and family
  function automatic acl_rule_t open_rule(input int unsigned vrf, input int unsigned family,
                                          input int unsigned rank, input logic [1:0] action);
    acl_rule_t rule;
    rule = '0;
    rule.rank = 16'(rank);
    rule.action = action;
    rule.vrf = vrf[0];
    rule.family = family[0];
    rule.sport_high = 16'd3;
    rule.dport_high = 16'd3;
    rule.protocol_any = 1'b1;
    rule.dscp_any = 1'b1;
    rule.priority_any = 1'b1;
    return rule;
  endfunction

  // Rule of the IPv6 table whose hashed fields are all alike
  // Source 1/1, destination 01/2 and protocol 6 are what the tuple of
  // table 1 hashes, so every one of these rules shares one bucket pair.
  function automatic acl_rule_t crowded_rule(input int unsigned id);
    acl_rule_t rule;
    rule = open_rule(0, 1, 1, PERMIT);
    rule.src_prefix = 4'b1000;
    rule.src_len = 8'd1;
    rule.dst_prefix = 4'b0100;
    rule.dst_len = 8'd2;
    rule.protocol_any = 1'b0;
    rule.protocol = 8'd6;
    case (id)
      1: begin
        rule.rank = 16'd2;
        rule.action = DENY;
        rule.dst_prefix = 4'b0110;
        rule.dst_len = 8'd3;
      end
      2: begin
        rule.rank = 16'd3;
        rule.action = REMARK;
        rule.traffic = 3'd2;
        rule.dst_prefix = 4'b0101;
        rule.dst_len = 8'd4;
      end
      3: begin
        rule.rank = 16'd2;
        rule.action = REDIRECT;
        rule.target = 16'd3;
        rule.dst_len = 8'd3;
        rule.sport_high = 16'd1;
      end
      4: begin
        rule.rank = 16'd3;
        rule.action = DENY;
        rule.dst_prefix = 4'b0111;
        rule.dst_len = 8'd4;
        rule.sport_low = 16'd1;
        rule.sport_high = 16'd2;
      end
      6: begin
        rule.rank = 16'd3;
        rule.action = REDIRECT;
        rule.target_ecmp = 1'b1;
        rule.target = 16'(GROUP);
        rule.dport_low = 16'd3;
      end
      ABSENT_RULE: begin
        rule.rank   = 16'd3;
        rule.action = DENY;
      end
      default: ;
    endcase
    return rule;
  endfunction

  // ACL staging as the tables must change
  task automatic stage_insert(input int unsigned id, input acl_rule_t rule);
    rule_store[id] = rule;
    rule_inserting[id] = 1'b1;
    staged_changes++;
  endtask

  task automatic apply_commit();
    for (int id = 0; id < RULE_IDS; id++) begin
      rule_live[id] = (rule_live[id] && !rule_deleting[id]) || rule_inserting[id];
      rule_inserting[id] = 1'b0;
      rule_deleting[id] = 1'b0;
    end
    if (staged_changes != 0) begin
      acl_generation = !acl_generation;
    end
    staged_changes = 0;
  endtask

  task automatic apply_discard();
    for (int id = 0; id < RULE_IDS; id++) begin
      rule_inserting[id] = 1'b0;
      rule_deleting[id]  = 1'b0;
    end
    staged_changes = 0;
  endtask

  function automatic logic [31:0] acl_state();
    int unsigned present;
    present = 0;
    for (int id = 0; id < RULE_IDS; id++) begin
      if (rule_live[id] || rule_inserting[id]) begin
        present++;
      end
    end
    return {16'(present), 8'(staged_changes), 7'd0, acl_generation};
  endfunction

  // ACL commands
  task automatic insert_rule(input int unsigned id, input acl_rule_t rule,
                             input int unsigned acl_table, input logic [15:0] tag,
                             input logic [7:0] code);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = 8'h30;
    beats[36:32] = 5'(acl_table);
    beats[55:40] = 16'(id);
    beats[71:56] = rule.rank;
    beats[73:72] = rule.action;
    beats[74] = rule.target_ecmp;
    beats[90:75] = rule.target;
    beats[93:91] = rule.traffic;
    beats[105:96] = 10'(rule.vrf);
    beats[106] = rule.family;
    beats[128+:128] = 128'(rule.src_prefix);
    beats[256+:128] = 128'(rule.dst_prefix);
    beats[391:384] = rule.src_len;
    beats[399:392] = rule.dst_len;
    beats[415:400] = rule.sport_low;
    beats[431:416] = rule.sport_high;
    beats[447:432] = rule.dport_low;
    beats[463:448] = rule.dport_high;
    beats[471:464] = rule.protocol;
    beats[472] = rule.protocol_any;
    beats[478:473] = rule.dscp;
    beats[479] = rule.dscp_any;
    beats[482:480] = rule.key_priority;
    beats[483] = rule.priority_any;
    $display("gates: insert rule %0d into table %0d, code %0d expected", id, acl_table, code);
    send_command(beats, 4, tag, code, '0);
    if (code == 0) begin
      stage_insert(id, rule);
    end
  endtask

  task automatic delete_rule(input int unsigned id, input logic [15:0] tag, input logic [7:0] code);
    $display("gates: delete rule %0d, code %0d expected", id, code);
    short_command(8'h31, {40'd0, 16'(id), 8'd0}, 1, tag, code, 1'b0);
    if (code == 0) begin
      if (rule_inserting[id]) begin
        rule_inserting[id] = 1'b0;
      end else begin
        rule_deleting[id] = 1'b1;
      end
      staged_changes++;
    end
  endtask

  task automatic commit_rules(input logic [15:0] tag);
    $display("gates: ACL commit of %0d changes", staged_changes);
    short_command(8'h32, '0, 1, tag, 8'd0, staged_changes == 0);
    apply_commit();
    expect_register(ACL_STATE, acl_state());
  endtask

  task automatic discard_rules(input logic [15:0] tag);
    $display("gates: ACL discard of %0d changes", staged_changes);
    short_command(8'h33, '0, 1, tag, 8'd0, staged_changes == 0);
    apply_discard();
    expect_register(ACL_STATE, acl_state());
  endtask

  // Tuple of a acl_table, in the ACL_TUPLE layout
  task automatic set_tuple(input int unsigned acl_table, input logic [19:0] tuple,
                           input logic [15:0] tag, input logic [7:0] code);
    $display("gates: tuple %05h for table %0d, code %0d expected", tuple, acl_table, code);
    short_command(8'h34, {36'd0, tuple, 3'd0, 5'(acl_table)}, 1, tag, code, 1'b0);
  endtask

  // Counter read of a rule, which restarts its counts
  task automatic read_counter(input int unsigned id, input logic [15:0] tag);
    logic [511:0] beats;
    beats = '0;
    beats[7:0] = 8'h40;
    beats[55:40] = 16'(id);
    $display("gates: counter of rule %0d, %0d packets expected", id, rule_packets[id]);
    send_command(beats, 1, tag, 8'd0, {
                 48'(rule_packets[id] * PACKET_LENGTH), 32'(rule_packets[id]), 16'd0});
    rule_packets[id] = 0;
  endtask

  // Return the expected state to what reset and initialization leave
  task automatic reset_model();
    for (int route = 0; route < ROUTES; route++) begin
      route_live[route] = 1'b0;
    end
    for (int id = 0; id < RULE_IDS; id++) begin
      rule_live[id] = 1'b0;
      rule_inserting[id] = 1'b0;
      rule_deleting[id] = 1'b0;
      rule_packets[id] = 0;
    end
    group_members = '{0, 0};
    hash_seed = '0;
    hash_rotate = '0;
    staged_changes = 0;
    acl_generation = 1'b0;
    error_count = 0;
    error_log = '0;
    irq_status = '0;
    irq_enable = '0;
    keys_accepted = '{0, 0};
    completions = 0;
    expect_head[0] = expect_tail[0];
    expect_head[1] = expect_tail[1];
    accept_index = '{expect_tail[0], expect_tail[1]};
  endtask

  // Offer keys on both lanes until each is taken, and queue their expected results
  task automatic send_keys(input logic [KEY_W-1:0] key0, input logic [KEY_W-1:0] key1);
    logic pending[2];
    int unsigned wait_cycles;
    pending = '{1'b1, 1'b1};
    key_tdata[0] = key0;
    key_tdata[1] = key1;
    queue_expected(0, key0);
    queue_expected(1, key1);
    wait_cycles = 0;
    while ((pending[0] || pending[1]) && wait_cycles < INIT_LIMIT) begin
      key_tvalid[0] = pending[0];
      key_tvalid[1] = pending[1];
      step();
      wait_cycles++;
      for (int lane = 0; lane < 2; lane++) begin
        if (key_fire[lane]) begin
          pending[lane] = 1'b0;
        end
      end
    end
    key_tvalid = '{1'b0, 1'b0};
    if (pending[0] || pending[1]) begin
      fail("keys not taken");
    end
  endtask

  task automatic drain_results();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((expect_head[0] != expect_tail[0] || expect_head[1] != expect_tail[1]) &&
           wait_cycles < DRAIN_LIMIT) begin
      step();
      wait_cycles++;
    end
    checks++;
    if (expect_head[0] != expect_tail[0] || expect_head[1] != expect_tail[1]) begin
      fail($sformatf(
           "results missing: lane 0 %0d, lane 1 %0d",
           expect_tail[0] - expect_head[0],
           expect_tail[1] - expect_head[1]
           ));
    end

    // Allow a few more cycles for a result that should not come
    repeat (4) step();
  endtask

  // Look up every address of both VRFs and families on both lanes
  task automatic sweep_table(input int unsigned offset);
    timing_lookups = 1'b1;
    for (int index = 0; index < LOOKUPS; index++) begin
      int unsigned vrf;
      int unsigned family;
      vrf = index[5];
      family = index[4];
      send_keys(make_key(vrf, family, index[3:0], index + offset, (index + offset) % 8), make_key(
                vrf, family, 15 - index[3:0], index + 3 + offset, (index + 3 + offset) % 8));
    end
    timing_lookups = 1'b0;
    drain_results();
  endtask

  // Look up the group routes with every source address and port
  task automatic sweep_groups();
    timing_lookups = 1'b1;
    for (int index = 0; index < LOOKUPS; index++) begin
      send_keys(make_key(0, 1, 8 + index[1:0], index[5:2], index % 8), make_key(
                1, 0, {index[3:2], 1'b1, index[0]}, index * 5, index % 8));
    end
    timing_lookups = 1'b0;
    drain_results();
  endtask

  // Check that some lookup was decided by each action
  task automatic check_action_reach();
    checks++;
    for (int action = 0; action < 4; action++) begin
      if (action_hits[action] == 0) begin
        fail($sformatf("no lookup was decided by action %0d", action));
      end
    end
    $display("gates: lookups decided by permit %0d, deny %0d, redirect %0d, remark %0d",
             action_hits[PERMIT], action_hits[DENY], action_hits[REDIRECT], action_hits[REMARK]);
  endtask

  // Check that the lookups reached every bucket of the group
  task automatic check_bucket_reach();
    checks++;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      if (bucket_hits[bucket] == 0) begin
        fail($sformatf("no lookup chose bucket %0d of group %0d", bucket, GROUP));
      end
      bucket_hits[bucket] = 0;
    end
  endtask

  // Offer a new key on a lane whenever its last one was taken
  // Lane 0's sink is stalled in pattern 0. In pattern 1 lane 1's sink
  // takes results in two cycles of every five.
  int unsigned stream_count[2] = '{0, 0};
  int unsigned stream_accepted[2];

  task automatic stream_keys(input int unsigned cycles, input int unsigned pattern);
    int unsigned first_result;
    int unsigned gaps;
    stream_accepted = '{0, 0};
    first_result = 0;
    gaps = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      res_tready[0] = (pattern != 0);
      res_tready[1] = (pattern != 1) || (cycle % 5 >= 3);
      for (int lane = 0; lane < 2; lane++) begin
        if (!key_tvalid[lane]) begin
          int unsigned index;
          index = stream_count[lane];
          key_tdata[lane] =
              make_key(index[5], index[4], index[3:0] ^ (lane * 5), index * 7 + lane, index % 8);
          queue_expected(lane, key_tdata[lane]);
          key_tvalid[lane] = 1'b1;
          stream_count[lane]++;
        end
      end
      step();
      for (int lane = 0; lane < 2; lane++) begin
        if (key_fire[lane]) begin
          stream_accepted[lane]++;
        end
      end

      // Count the cycles without a lane 1 result once its results have begun
      if (res_fire[1] && first_result == 0) begin
        first_result = cycle + 1;
      end else if (!res_fire[1] && first_result != 0) begin
        gaps++;
      end
    end

    // With its sink ready and a key in every cycle lane 1 returns a result in every cycle
    if (pattern == 0) begin
      checks++;
      if (first_result == 0 || gaps != 0) begin
        fail($sformatf("lane 1 results during the stall: first in cycle %0d, %0d cycles without one",
                       first_result, gaps));
      end else begin
        $display("gates: lane 1 returned a result in every cycle from cycle %0d of the stall",
                 first_result - 1);
      end
    end
  endtask

  // Let the offered keys go in with both sinks ready
  task automatic end_stream();
    int unsigned wait_cycles;
    res_tready  = '{1'b1, 1'b1};
    wait_cycles = 0;
    while ((key_tvalid[0] || key_tvalid[1]) && wait_cycles < DRAIN_LIMIT) begin
      step();
      wait_cycles++;
    end
    checks++;
    if (key_tvalid[0] || key_tvalid[1]) begin
      fail("streamed keys not taken");
      key_tvalid = '{1'b0, 1'b0};
    end
    drain_results();
  endtask
