// Gate-level reference model and checks

  // Route table of the test
  int unsigned route_vrf[ROUTES];
  int unsigned route_family[ROUTES];
  int unsigned route_len[ROUTES];
  int unsigned route_prefix[ROUTES];
  int unsigned route_target[ROUTES];
  logic route_ecmp[ROUTES];
  logic route_live[ROUTES];
  int unsigned nh_data[NEXT_HOPS];

  initial begin
    route_vrf    = '{0, 0, 0, 0, 0, 1, 1, 1, 0, 1, 1, 0};
    route_family = '{0, 0, 1, 1, 1, 0, 1, 1, 1, 0, 1, 0};
    route_len    = '{1, 2, 0, 3, 4, 0, 2, 1, 2, 1, 3, 2};
    route_prefix = '{2, 3, 0, 6, 7, 0, 8, 0, 8, 2, 8, 1};
    route_target = '{1, 2, 3, 0, 2, 0, 1, 3, GROUP, GROUP, EMPTY_GROUP, 0};
    route_ecmp   = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 0};
    route_live   = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    nh_data      = '{4'h5, 4'hA, 4'h3, 4'hC};
  end

  // ECMP groups and flow hash as the testbench expects them
  int unsigned group_members[GROUPS];
  int unsigned group_bucket[GROUPS][BUCKETS];
  int unsigned bucket_hits[BUCKETS];
  logic [31:0] hash_seed = '0;
  logic [4:0] hash_rotate = '0;

  // ACL state as the testbench expects it
  typedef struct packed {
    logic [15:0] rank;
    logic [1:0]  action;
    logic        target_ecmp;
    logic [15:0] target;
    logic [2:0]  traffic;
    logic        vrf;
    logic        family;
    logic [3:0]  src_prefix;
    logic [7:0]  src_len;
    logic [3:0]  dst_prefix;
    logic [7:0]  dst_len;
    logic [15:0] sport_low;
    logic [15:0] sport_high;
    logic [15:0] dport_low;
    logic [15:0] dport_high;
    logic [7:0]  protocol;
    logic        protocol_any;
    logic [5:0]  dscp;
    logic        dscp_any;
    logic [2:0]  key_priority;
    logic        priority_any;
  } acl_rule_t;

  int unsigned acl_packets = 0;
  int unsigned acl_lookups = 0;
  acl_rule_t rule_store[RULE_IDS];
  logic rule_live[RULE_IDS];
  logic rule_inserting[RULE_IDS];
  logic rule_deleting[RULE_IDS];
  int unsigned rule_packets[RULE_IDS];
  int unsigned action_hits[4];
  int unsigned staged_changes = 0;
  logic acl_generation = 1'b0;

  // Error and interrupt registers as the testbench expects them
  int unsigned error_count = 0;
  logic [31:0] error_log = '0;
  logic [1:0] irq_status = '0;
  logic [1:0] irq_enable = '0;

  // Sampled state of the current cycle
  int unsigned cycle_count = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned phase_checks = 0;
  int unsigned phase_errors = 0;
  logic key_fire[2];
  logic res_fire[2];
  logic [RESULT_W-1:0] res_seen[2];
  logic res_held[2] = '{1'b0, 1'b0};
  logic [RESULT_W-1:0] res_held_data[2];
  int unsigned closed_cycles = 0;
  logic cpl_held = 1'b0;
  logic [127:0] cpl_held_data;
  logic b_held = 1'b0;
  logic [1:0] b_held_data;
  logic r_held = 1'b0;
  logic [33:0] r_held_data;
  logic cmd_fire;
  logic cpl_fire;
  logic [127:0] cpl_seen;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [1:0] bresp_seen;
  logic ar_fire;
  logic r_fire;
  logic [31:0] rdata_seen;
  logic [1:0] rresp_seen;
  logic checking_x = 1'b0;
  logic irq_seen;
  logic completion_wanted = 1'b0;
  logic acl_build = 1'b0;
  int unsigned keys_accepted[2] = '{0, 0};
  int unsigned completions = 0;

  // Expected results per lane, in order
  // Keys of the table and group sweeps are timed, because the sinks take
  // every result then and the result queues start empty.
  logic [RESULT_W-1:0] expect_result[2][0:EXPECT_DEPTH-1];
  logic expect_timed[2][0:EXPECT_DEPTH-1];
  int unsigned expect_accept[2][0:EXPECT_DEPTH-1];
  int unsigned accept_index[2] = '{0, 0};
  logic timing_lookups = 1'b0;
  int unsigned lookup_latency = 0;
  int unsigned timed_results = 0;
  int unsigned expect_head[2] = '{0, 0};
  int unsigned expect_tail[2] = '{0, 0};

  task automatic fail(input string message);
    errors++;
    $display("gates: FAIL cycle %0d: %s", cycle_count, message);
    if (errors == ERROR_LIMIT) begin
      $display("gates: stopped after %0d errors, %0d checks, %0d cycles", errors, checks,
               cycle_count);
      $display("gates: FAIL");
      $finish;
    end
  endtask

  // Check that every control output is known
  // The reduction XOR is unknown when any bit is. Icarus reports a
  // concatenation of nets as unknown under $isunknown, so it is not used.
  task automatic check_known();
    logic [13:0] controls;
    controls = {
      key_tready[0],
      key_tready[1],
      res_tvalid[0],
      res_tvalid[1],
      cmd_tready,
      cpl_tvalid,
      awready,
      wready,
      bvalid,
      arready,
      rvalid,
      irq,
      2'b00
    };
    checks++;
    if ((^controls) === 1'bx) begin
      fail($sformatf("unknown control output %b", controls));
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (res_tvalid[lane] === 1'b1 && (^res_tdata[lane]) === 1'bx) begin
        fail($sformatf("lane %0d result with unknown bits %h", lane, res_tdata[lane]));
      end
    end
    if (cpl_tvalid === 1'b1 && (^cpl_tdata) === 1'bx) begin
      fail($sformatf("completion with unknown bits %h", cpl_tdata));
    end
    if (rvalid === 1'b1 && ((^rdata) === 1'bx || (^rresp) === 1'bx)) begin
      fail($sformatf("register read with unknown bits %b resp %b", rdata, rresp));
    end
  endtask

  // Check that a refused result, completion or response is offered unchanged
  // Reset closes every port, so nothing is held across a cycle with rst high.
  task automatic check_held();
    for (int lane = 0; lane < 2; lane++) begin
      if (res_held[lane] && rst === 1'b0) begin
        checks++;
        if (res_tvalid[lane] !== 1'b1 || res_tdata[lane] !== res_held_data[lane]) begin
          fail($sformatf(
               "lane %0d result %h withdrawn or changed to %h while refused",
               lane,
               res_held_data[lane],
               res_tdata[lane]
               ));
        end
      end
      res_held[lane] = (res_tvalid[lane] === 1'b1) && !res_tready[lane] && rst === 1'b0;
      res_held_data[lane] = res_tdata[lane];
    end
    if (cpl_held && rst === 1'b0) begin
      checks++;
      if (cpl_tvalid !== 1'b1 || cpl_tdata !== cpl_held_data) begin
        fail($sformatf("completion %h withdrawn or changed to %h while refused", cpl_held_data,
                       cpl_tdata));
      end
    end
    cpl_held = (cpl_tvalid === 1'b1) && !cpl_tready && rst === 1'b0;
    cpl_held_data = cpl_tdata;
    if (b_held && rst === 1'b0) begin
      checks++;
      if (bvalid !== 1'b1 || bresp !== b_held_data) begin
        fail($sformatf("write response %0d withdrawn or changed to %0d while refused", b_held_data,
                       bresp));
      end
    end
    b_held = (bvalid === 1'b1) && !bready && rst === 1'b0;
    b_held_data = bresp;
    if (r_held && rst === 1'b0) begin
      checks++;
      if (rvalid !== 1'b1 || {rresp, rdata} !== r_held_data) begin
        fail($sformatf("read response %h withdrawn or changed to %h while refused", r_held_data,
                       {rresp, rdata}));
      end
    end
    r_held = (rvalid === 1'b1) && !rready && rst === 1'b0;
    r_held_data = {rresp, rdata};
  endtask

  // Check that every ready and valid of the block and irq are low
  task automatic check_closed(input string what);
    logic [11:0] ports;
    ports = {
      key_tready[0],
      key_tready[1],
      cmd_tready,
      res_tvalid[0],
      res_tvalid[1],
      cpl_tvalid,
      awready,
      wready,
      arready,
      bvalid,
      rvalid,
      irq
    };
    checks++;
    if (ports !== 12'd0) begin
      fail($sformatf("%s: port open, key ready %b%b command ready %b result valid %b%b completion valid %b AXI4-Lite aw w ar b r %b%b%b%b%b irq %b",
                     what, ports[11], ports[10], ports[9], ports[8], ports[7], ports[6],
                     ports[5], ports[4], ports[3], ports[2], ports[1], ports[0]));
    end
  endtask

  // Flip each key valid for a moment and expect its ready to stay
  task automatic check_ready_alone();
    logic ready_before;
    for (int lane = 0; lane < 2; lane++) begin
      ready_before = key_tready[lane];
      key_tvalid[lane] = !key_tvalid[lane];
      #0.1;
      checks++;
      if (key_tready[lane] !== ready_before) begin
        fail($sformatf("lane %0d key ready %b follows key valid %b in the same cycle, %b before",
                       lane, key_tready[lane], key_tvalid[lane], ready_before));
      end
      key_tvalid[lane] = !key_tvalid[lane];
      #0.1;
    end
  endtask

  // Sample one cycle before the clock edge, then step past it
  task automatic step();
    #7.5;
    if (checking_x && rst === 1'b0) begin
      check_ready_alone();
    end
    #0.1;
    if (rst === 1'b1) begin
      check_closed("reset high");
    end else if (closed_cycles != 0) begin
      check_closed($sformatf("cycle %0d after reset", RESET_STAGES - closed_cycles));
      closed_cycles--;
    end
    if (checking_x) begin
      check_known();
      check_held();
    end
    for (int lane = 0; lane < 2; lane++) begin
      key_fire[lane] = key_tvalid[lane] && (key_tready[lane] === 1'b1);
      res_fire[lane] = res_tready[lane] && (res_tvalid[lane] === 1'b1);
      res_seen[lane] = res_tdata[lane];
    end
    cmd_fire = cmd_tvalid && (cmd_tready === 1'b1);
    cpl_fire = cpl_tready && (cpl_tvalid === 1'b1);
    cpl_seen = cpl_tdata;
    aw_fire = awvalid && (awready === 1'b1);
    w_fire = wvalid && (wready === 1'b1);
    b_fire = bready && (bvalid === 1'b1);
    bresp_seen = bresp;
    ar_fire = arvalid && (arready === 1'b1);
    r_fire = rready && (rvalid === 1'b1);
    rdata_seen = rdata;
    rresp_seen = rresp;
    irq_seen = irq;
    @(posedge clk);
    #1;
    cycle_count++;
    if (cpl_fire) begin
      completions++;
      if (!completion_wanted) begin
        fail($sformatf("unexpected completion %h", cpl_seen));
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (key_fire[lane]) begin
        key_tvalid[lane] = 1'b0;
        keys_accepted[lane]++;
        expect_accept[lane][accept_index[lane]] = cycle_count;
        accept_index[lane]++;
      end
      if (res_fire[lane]) begin
        check_result(lane, res_seen[lane]);
      end
    end
  endtask

  task automatic check_result(input int lane, input logic [RESULT_W-1:0] result);
    checks++;
    if (expect_head[lane] == expect_tail[lane]) begin
      fail($sformatf("lane %0d unexpected result %h", lane, result));
    end else begin
      if (result !== expect_result[lane][expect_head[lane]]) begin
        fail($sformatf(
             "lane %0d result %h, expected %h", lane, result, expect_result[lane][expect_head[lane]]
             ));
      end
      if (expect_timed[lane][expect_head[lane]]) begin
        check_latency(lane, cycle_count - expect_accept[lane][expect_head[lane]]);
      end
      expect_head[lane]++;
    end
  endtask

  // Expect every timed result after the latency of the first one
  task automatic check_latency(input int lane, input int unsigned latency);
    checks++;
    timed_results++;
    if (lookup_latency == 0) begin
      lookup_latency = latency;
      $display("gates: lookup latency %0d cycles on lane %0d", latency, lane);
    end else if (latency != lookup_latency) begin
      fail($sformatf("lane %0d result after %0d cycles, expected %0d", lane, latency,
                     lookup_latency));
    end
  endtask

  // Print the checks and errors of one part of the test
  task automatic end_phase(input string name);
    $display("gates: %s, %0d checks, %0d errors", name, checks - phase_checks,
             errors - phase_errors);
    phase_checks = checks;
    phase_errors = errors;
  endtask

  // Flow hash: serial CRC-32 from the top bit, rotated right
  function automatic int unsigned flow_bucket(input logic [KEY_W-1:0] key);
    logic [HASH_W-1:0] data;
    logic [31:0] crc;
    logic feedback;
    data = {15'd0, key[8], 7'd0, key[9], key[3:0], key[7:4], key[11:10], key[13:12], key[21:14]};
    crc  = hash_seed;
    for (int index = HASH_W - 1; index >= 0; index--) begin
      feedback = data[index] ^ crc[31];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'h0);
    end
    crc = (crc >> hash_rotate) | (crc << (6'd32 - hash_rotate));
    return crc[1:0];
  endfunction

  // Longest live route of a VRF and family that holds an address, or -1
  function automatic int longest_route(input int unsigned vrf, input int unsigned family,
                                       input int unsigned address, input int unsigned below);
    int best;
    int unsigned width;
    width = family ? ADDR_W : V4_ADDR_W;
    best  = -1;
    for (int route = 0; route < ROUTES; route++) begin
      if (route_live[route] && route_vrf[route] == vrf && route_family[route] == family &&
          route_len[route] < below &&
          (route_len[route] == 0 ||
           (address >> (width - route_len[route])) ==
           (route_prefix[route] >> (width - route_len[route])))) begin
        if (best < 0 || route_len[route] > route_len[best]) begin
          best = route;
        end
      end
    end
    return best;
  endfunction

  // Prefix match on the address width of a family
  function automatic logic prefix_matches(input int unsigned family, input int unsigned address,
                                          input int unsigned prefix, input int unsigned length);
    int unsigned width;
    width   = family ? ADDR_W : V4_ADDR_W;
    address = address & ((1 << width) - 1);
    prefix  = prefix & ((1 << width) - 1);
    return length == 0 || (address >> (width - length)) == (prefix >> (width - length));
  endfunction

  function automatic logic rule_matches(input acl_rule_t rule, input logic [KEY_W-1:0] key);
    logic matched;
    matched = key[8] == rule.vrf && key[9] == rule.family;
    matched &= prefix_matches(rule.family, key[7:4], rule.src_prefix, rule.src_len);
    matched &= prefix_matches(rule.family, key[3:0], rule.dst_prefix, rule.dst_len);
    matched &= key[11:10] >= rule.sport_low && key[11:10] <= rule.sport_high;
    matched &= key[13:12] >= rule.dport_low && key[13:12] <= rule.dport_high;
    matched &= rule.protocol_any || key[21:14] == rule.protocol;
    matched &= rule.dscp_any || key[27:22] == rule.dscp;
    matched &= rule.priority_any || key[30:28] == rule.key_priority;
    return matched;
  endfunction

  // Visible rule that wins a key, or -1
  // The highest rank wins, and the lower identifier between equal ranks.
  function automatic int acl_winner(input logic [KEY_W-1:0] key);
    int winner;
    acl_rule_t candidate;
    logic [15:0] best_rank;
    logic matched;
    winner = -1;
    best_rank = '0;
    if (acl_build) begin
      for (int id = 0; id < RULE_IDS; id++) begin
        candidate = rule_store[id];
        matched   = rule_live[id] && rule_matches(candidate, key);
        if (matched && (winner < 0 || candidate.rank > best_rank)) begin
          winner = id;
          best_rank = candidate.rank;
        end
      end
    end
    return winner;
  endfunction

  // Reference lookup: longest match, the ACL action, then the ECMP bucket
  function automatic logic [RESULT_W-1:0] reference(input logic [KEY_W-1:0] key);
    int best;
    int unsigned family;
    int unsigned address;
    int unsigned target;
    logic hit;
    logic ecmp;
    logic deny;
    int winner;
    acl_rule_t rule;
    logic [RESULT_W-1:0] result;
    family = key[9];
    address = key[3:0] & ((1 << (family ? ADDR_W : V4_ADDR_W)) - 1);
    best = longest_route(key[8], family, address, ADDR_W + 1);
    result = '0;
    result[6:4] = key[30:28];
    hit = (best >= 0);
    ecmp = hit ? route_ecmp[best] : 1'b0;
    target = hit ? route_target[best] : 0;

    deny = 1'b0;
    winner = acl_winner(key);
    if (winner >= 0) begin
      result[3] = 1'b1;
      result[28:13] = 16'(winner);
      rule = rule_store[winner];
      case (rule.action)
        DENY: deny = 1'b1;
        REDIRECT: begin
          hit = 1'b1;
          ecmp = rule.target_ecmp;
          target = rule.target;
        end
        REMARK: result[6:4] = rule.traffic;
        default: ;
      endcase
    end

    // Deny clears every route field
    if (deny) begin
      result[1:0] = 2'd2;
      return result;
    end

    if (hit && ecmp) begin
      if (group_members[target] == 0) begin
        hit = 1'b0;
      end else begin
        result[2] = 1'b1;
        result[29] = target[0];
        target = group_bucket[target][flow_bucket(key)];
      end
    end

    if (hit) begin
      result[1:0] = 2'd1;
      if (best >= 0) begin
        result[7] = (route_len[best] == 0);
        result[10:8] = route_len[best][2:0];
      end
      result[12:11] = target[1:0];
      result[34:31] = nh_data[target][3:0];
    end
    return result;
  endfunction

  // Queue the expected result of a key and count what it reaches
  task automatic queue_expected(input int lane, input logic [KEY_W-1:0] key);
    logic [RESULT_W-1:0] result;
    acl_rule_t rule;
    if (expect_tail[lane] == EXPECT_DEPTH) begin
      fail("expected result store full");
      $finish;
    end
    result = reference(key);
    expect_result[lane][expect_tail[lane]] = result;
    expect_timed[lane][expect_tail[lane]] = timing_lookups;
    expect_tail[lane]++;
    if (result[2] && result[29] == GROUP[0]) begin
      bucket_hits[flow_bucket(key)]++;
    end
    if (acl_winner(key) >= 0) begin
      rule = rule_store[acl_winner(key)];
      rule_packets[acl_winner(key)]++;
      action_hits[rule.action]++;
    end
    if (acl_winner(key) == RULE_ID) begin
      acl_packets++;
    end
    if (acl_build && key[8] == RULE_VRF[0] && key[9] == 1'b0) begin
      acl_lookups++;
    end
  endtask

  function automatic logic [KEY_W-1:0] make_key(input int unsigned vrf, input int unsigned family,
                                                input int unsigned dst, input int unsigned src,
                                                input int unsigned prio);
    logic [KEY_W-1:0] key;
    key = '0;
    key[3:0] = dst[3:0];
    key[7:4] = src[3:0];
    key[8] = vrf[0];
    key[9] = family[0];
    key[11:10] = src[1:0];
    key[13:12] = dst[1:0];
    key[21:14] = 8'd6;
    key[30:28] = prio[2:0];
    key[46:31] = 16'(PACKET_LENGTH);
    return key;
  endfunction

  // ECMP member add and remove, as the buckets must change
  task automatic model_member_add(input int unsigned group, input int unsigned member);
    int unsigned held  [NEXT_HOPS];
    int unsigned share;
    int unsigned owner;

    // Give every bucket to the first member
    if (group_members[group] == 0) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        group_bucket[group][bucket] = member;
      end
      group_members[group] = 1;
    end else begin

      // Count the buckets of each member
      for (int index = 0; index < NEXT_HOPS; index++) begin
        held[index] = 0;
      end
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        held[group_bucket[group][bucket]]++;
      end

      // Take buckets from members above share + 1, then from those at share + 1
      share = BUCKETS / (group_members[group] + 1);
      for (int pass = 0; pass < 2; pass++) begin
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          owner = group_bucket[group][bucket];
          if (held[member] < share &&
              ((pass == 0 && held[owner] > share + 1) ||
               (pass == 1 && held[owner] == share + 1))) begin
            held[owner]--;
            held[member]++;
            group_bucket[group][bucket] = member;
          end
        end
      end
      group_members[group]++;
    end
  endtask

  task automatic model_member_remove(input int unsigned group, input int unsigned member);
    int unsigned held[NEXT_HOPS];
    int unsigned order[BUCKETS];
    int unsigned count;
    int unsigned share;
    int chosen;

    // Leave the buckets of a last member as they are
    if (group_members[group] == 1) begin
      group_members[group] = 0;
    end else begin

      // Find the member order before any bucket moves
      for (int index = 0; index < NEXT_HOPS; index++) begin
        held[index] = 0;
      end
      count = 0;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (held[group_bucket[group][bucket]] == 0 && group_bucket[group][bucket] != member) begin
          order[count] = group_bucket[group][bucket];
          count++;
        end
        held[group_bucket[group][bucket]]++;
      end

      // Hand out the removed member's buckets
      share = BUCKETS / (group_members[group] - 1);
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (group_bucket[group][bucket] == member) begin
          chosen = -1;
          for (int index = 0; index < count && chosen < 0; index++) begin
            if (held[order[index]] < share) begin
              chosen = order[index];
            end
          end
          for (int index = 0; index < count && chosen < 0; index++) begin
            if (held[order[index]] == share) begin
              chosen = order[index];
            end
          end
          held[chosen]++;
          group_bucket[group][bucket] = chosen;
        end
      end
      group_members[group]--;
    end
  endtask
