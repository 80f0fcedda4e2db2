// Gate-level top test at the proof parameter set

`timescale 1ns / 10ps

module gr_fib_gates_tb;

  // Field layout at the proof parameter set
  localparam int KEY_W = 48;
  localparam int RESULT_W = 35;
  localparam int HASH_W = 44;
  localparam int V4_ADDR_W = 2;
  localparam int ADDR_W = 4;
  localparam int NEXT_HOPS = 4;
  localparam int GROUPS = 2;
  localparam int BUCKETS = 4;
  localparam int PACKET_LENGTH = 64;

  // Test sizes and limits
  localparam int INIT_LIMIT = 20000;
  localparam int RESULT_LIMIT = 200;
  localparam int DRAIN_LIMIT = 1000;
  localparam int ERROR_LIMIT = 50;
  localparam int LOOKUPS = 64;
  localparam int EXPECT_DEPTH = 4096;
  localparam int STALL_CYCLES = 300;
  localparam int STALL_KEYS = 130;

  // Route list
  // Routes 0 to 7 are added first, 8 to 10 point at ECMP groups, and 11 is
  // never added, so its delete must report no change.
  localparam int ROUTES = 12;
  localparam int FIRST_ROUTES = 8;
  localparam int GROUP_ROUTE_FIRST = 8;
  localparam int GROUP_ROUTE_LAST = 10;
  localparam int ABSENT_ROUTE = 11;

  // Group under test
  localparam int GROUP = 1;
  localparam int EMPTY_GROUP = 0;

  // ACL rule of the route-ACL build
  localparam int RULE_ID = 5;
  localparam int RULE_RANK = 1;
  localparam int RULE_VRF = 1;
  localparam int RULE_SRC_PREFIX = 2;
  localparam int RULE_SRC_LEN = 1;
  localparam int RULE_DPORT_LOW = 1;
  localparam int RULE_DPORT_HIGH = 2;
  localparam int RULE_PROTOCOL = 6;
  localparam int RULE_NEXT_HOP = 2;

  // ACL rule model
  localparam int RULE_IDS = 8;
  localparam int ABSENT_RULE = 7;
  localparam int STAGE_DEPTH = 4;
  localparam int CROWDED_TABLE = 1;
  localparam logic [1:0] PERMIT = 2'd0;
  localparam logic [1:0] DENY = 2'd1;
  localparam logic [1:0] REDIRECT = 2'd2;
  localparam logic [1:0] REMARK = 2'd3;

  // Completion codes
  localparam logic [7:0] BAD_OPCODE = 8'd1;
  localparam logic [7:0] BAD_FRAME = 8'd2;
  localparam logic [7:0] BAD_FIELD = 8'd3;
  localparam logic [7:0] UNSUPPORTED = 8'd6;
  localparam logic [7:0] NOT_FOUND = 8'd7;
  localparam logic [7:0] TABLE_FULL = 8'd8;
  localparam logic [7:0] STAGE_FULL = 8'd9;
  localparam logic [7:0] NOT_MEMBER = 8'd10;
  localparam logic [7:0] MEMBER_EXISTS = 8'd12;
  localparam logic [7:0] RULE_EXISTS = 8'd13;
  localparam logic [7:0] TABLE_BUSY = 8'd14;

  // Register addresses
  localparam logic [11:0] STATUS = 12'h010;
  localparam logic [11:0] ERR_LOG = 12'h014;
  localparam logic [11:0] ERR_COUNT = 12'h018;
  localparam logic [11:0] UNMAPPED = 12'h01C;
  localparam logic [11:0] IRQ_STATUS = 12'h020;
  localparam logic [11:0] IRQ_ENABLE = 12'h024;
  localparam logic [11:0] HASH_SEED = 12'h030;
  localparam logic [11:0] HASH_ROTATE = 12'h034;
  localparam logic [11:0] LOOKUPS0 = 12'h050;
  localparam logic [11:0] LOOKUPS1 = 12'h054;
  localparam logic [11:0] COMMANDS = 12'h058;
  localparam logic [11:0] ACL_STATE = 12'h060;
  localparam logic [11:0] ACL_TUPLE = 12'h200;

  // Reset during traffic
  localparam int TRAFFIC_CYCLES = 40;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 8;
  localparam logic [31:0] STALE_SEED = 32'h1234_5678;
  localparam logic [31:0] FRESH_SEED = 32'h0000_0015;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic key_tvalid[2];
  wire key_tready[2];
  logic [KEY_W-1:0] key_tdata[2];
  wire res_tvalid[2];
  logic res_tready[2];
  wire [RESULT_W-1:0] res_tdata[2];

  logic cmd_tvalid = 1'b0;
  wire cmd_tready;
  logic [127:0] cmd_tdata = '0;
  logic cmd_tlast = 1'b0;
  wire cpl_tvalid;
  logic cpl_tready = 1'b1;
  wire [127:0] cpl_tdata;

  logic awvalid = 1'b0;
  wire awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  wire wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  wire bvalid;
  logic bready = 1'b1;
  wire [1:0] bresp;
  logic arvalid = 1'b0;
  wire arready;
  logic [11:0] araddr = '0;
  wire rvalid;
  logic rready = 1'b1;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire irq;

  gr_fib dut (
      .clk           (clk),
      .rst           (rst),
      .key0_tvalid   (key_tvalid[0]),
      .key0_tready   (key_tready[0]),
      .key0_tdata    (key_tdata[0]),
      .key1_tvalid   (key_tvalid[1]),
      .key1_tready   (key_tready[1]),
      .key1_tdata    (key_tdata[1]),
      .res0_tvalid   (res_tvalid[0]),
      .res0_tready   (res_tready[0]),
      .res0_tdata    (res_tdata[0]),
      .res1_tvalid   (res_tvalid[1]),
      .res1_tready   (res_tready[1]),
      .res1_tdata    (res_tdata[1]),
      .cmd_tvalid    (cmd_tvalid),
      .cmd_tready    (cmd_tready),
      .cmd_tdata     (cmd_tdata),
      .cmd_tlast     (cmd_tlast),
      .cpl_tvalid    (cpl_tvalid),
      .cpl_tready    (cpl_tready),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq)
  );

  always #5 clk = ~clk;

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
  logic [RESULT_W-1:0] expect_result[2][0:EXPECT_DEPTH-1];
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

  // Check that a result refused in the last cycle is still offered unchanged
  task automatic check_held();
    for (int lane = 0; lane < 2; lane++) begin
      if (res_held[lane]) begin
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
      res_held[lane] = (res_tvalid[lane] === 1'b1) && !res_tready[lane];
      res_held_data[lane] = res_tdata[lane];
    end
  endtask

  // Sample one cycle before the clock edge, then step past it
  task automatic step();
    #8;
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
      expect_head[lane]++;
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
    int unsigned wait_cycles;
    logic address_done;
    logic data_done;
    logic response_done;
    awaddr = address;
    awvalid = 1'b1;
    wdata = value;
    wstrb = 4'hF;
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
    for (int index = 0; index < LOOKUPS; index++) begin
      int unsigned vrf;
      int unsigned family;
      vrf = index[5];
      family = index[4];
      send_keys(make_key(vrf, family, index[3:0], index + offset, (index + offset) % 8), make_key(
                vrf, family, 15 - index[3:0], index + 3 + offset, (index + 3 + offset) % 8));
    end
    drain_results();
  endtask

  // Look up the group routes with every source address and port
  task automatic sweep_groups();
    for (int index = 0; index < LOOKUPS; index++) begin
      send_keys(make_key(0, 1, 8 + index[1:0], index[5:2], index % 8), make_key(
                1, 0, {index[3:2], 1'b1, index[0]}, index * 5, index % 8));
    end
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
    stream_accepted = '{0, 0};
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

  initial begin
    logic [31:0] value;
    logic [1:0] response;
    logic [511:0] beats;
    int unsigned init_cycles;
    int unsigned key_wait;
    int unsigned wait_cycles;
    acl_rule_t rule;
    logic [511:0] traffic_beats;
    int unsigned beat;

    key_tvalid = '{1'b0, 1'b0};
    key_tdata = '{'0, '0};
    res_tready = '{1'b1, 1'b1};
    group_members = '{0, 0};
    bucket_hits = '{0, 0, 0, 0};
    acl_build = $test$plusargs("acl");
    reset_model();

    // Hold reset for eight cycles from unknown state
    $display("gates: reset");
    @(posedge clk);
    #1;
    repeat (8) step();

    // Release reset with a register read and a key on each lane pending
    $display("gates: register read and keys in the first cycle after reset");
    rst = 1'b0;
    checking_x = 1'b1;
    key_tdata[0] = make_key(0, 0, 3, 1, 5);
    key_tdata[1] = make_key(1, 1, 9, 2, 2);
    key_tvalid = '{1'b1, 1'b1};
    queue_expected(0, key_tdata[0]);
    queue_expected(1, key_tdata[1]);
    araddr  = 12'h000;
    arvalid = 1'b1;
    step();
    checks++;
    if (key_fire[0] || key_fire[1] || cmd_fire) begin
      fail("key or command taken in the first cycle after reset");
    end
    if (!ar_fire) begin
      $display("gates: register read not taken in the first cycle after reset");
    end
    while (!ar_fire) begin
      step();
    end
    arvalid = 1'b0;
    while (!r_fire && cycle_count < 64) begin
      step();
    end
    checks++;
    if (!r_fire || rdata_seen !== 32'h4752_4642 || rresp_seen !== 2'b00) begin
      fail($sformatf("ID read %h resp %0d after reset", rdata_seen, rresp_seen));
    end else begin
      $display("gates: ID reads %h at cycle %0d", rdata_seen, cycle_count);
    end

    // Wait for initialization while the keys wait
    init_cycles = 0;
    key_wait = 0;
    do begin
      read_register(12'h010, value, response);
      init_cycles = cycle_count;
    end while (value[0] !== 1'b1 && cycle_count < INIT_LIMIT);
    checks++;
    if (value[0] !== 1'b1) begin
      fail("initialization not done");
      $finish;
    end
    $display("gates: initialization done by cycle %0d", init_cycles);
    while ((key_tvalid[0] || key_tvalid[1]) && key_wait < RESULT_LIMIT) begin
      step();
      key_wait++;
    end
    checks++;
    if (key_tvalid[0] || key_tvalid[1]) begin
      fail("first keys not taken after initialization");
    end
    drain_results();

    // Identity and build registers
    expect_register(12'h000, 32'h4752_4642);
    expect_register(12'h004, 32'h0001_0000);
    expect_register(12'h008, {8'd1, 8'd2, 8'd2, 7'd0, acl_build});
    expect_register(12'h00C, {8'd2, 8'd1, 8'd1, 8'd2});

    // Write the next hops, then the routes behind a barrier
    $display("gates: next-hop writes, barrier and route adds");
    install_table(16'd100, 16'd200, 16'd300);

    $display("gates: %0d lookups per lane", LOOKUPS);
    sweep_table(0);
    end_phase("reset, registers, routes and lookups");

    // Fill group 1 with three members and point routes at it
    $display("gates: ECMP group %0d with three members, and a route to empty group %0d", GROUP,
             EMPTY_GROUP);
    member_command(8'h12, GROUP, 1, 16'd400);
    member_command(8'h12, GROUP, 3, 16'd401);
    member_command(8'h12, GROUP, 2, 16'd402);
    for (int route = GROUP_ROUTE_FIRST; route <= GROUP_ROUTE_LAST; route++) begin
      add_route(route, 16'(300 + route));
    end
    sweep_table(5);
    sweep_groups();
    check_bucket_reach();

    // Remove one member, then move the hash with seed and rotation
    $display("gates: ECMP member remove");
    member_command(8'h13, GROUP, 1, 16'd403);
    sweep_groups();
    check_bucket_reach();
    $display("gates: HASH_SEED and HASH_ROTATE writes");
    write_register(12'h030, 32'h9E37_79B9);
    hash_seed = 32'h9E37_79B9;
    write_register(12'h034, 32'd9);
    hash_rotate = 5'd9;
    expect_register(12'h030, 32'h9E37_79B9);
    expect_register(12'h034, 32'd9);
    sweep_groups();
    check_bucket_reach();
    end_phase("ECMP groups");

    // Delete routes down to a longer cover, to the default and to nothing
    $display("gates: route deletes");
    delete_route(ABSENT_ROUTE, 16'd500);
    delete_route(4, 16'd501);
    delete_route(8, 16'd502);
    delete_route(6, 16'd503);
    sweep_table(9);
    end_phase("route deletes");

    // Stall lane 0's results while keys keep coming on both lanes
    $display("gates: lane 0 results refused for %0d cycles", STALL_CYCLES);
    stream_keys(STALL_CYCLES, 0);
    checks++;
    if (stream_accepted[0] != STALL_KEYS || stream_accepted[1] != STALL_CYCLES) begin
      fail($sformatf(
           "keys taken during the stall: lane 0 %0d, expected %0d, lane 1 %0d, expected %0d",
           stream_accepted[0],
           STALL_KEYS,
           stream_accepted[1],
           STALL_CYCLES
           ));
    end else begin
      $display("gates: lane 0 took %0d keys and lane 1 %0d during the stall", stream_accepted[0],
               stream_accepted[1]);
    end
    $display("gates: lane 1 results taken in two cycles of five");
    stream_keys(STALL_CYCLES, 1);
    end_stream();
    end_phase("result back-pressure");

    // ACL rule insert, commit and hit, or an unsupported commit
    if (acl_build) begin
      $display("gates: ACL rule %0d staged, then committed", RULE_ID);
      beats = '0;
      beats[7:0] = 8'h30;
      beats[36:32] = 5'd0;
      beats[55:40] = 16'(RULE_ID);
      beats[71:56] = 16'(RULE_RANK);
      beats[73:72] = 2'd2;
      beats[90:75] = 16'(RULE_NEXT_HOP);
      beats[105:96] = 10'(RULE_VRF);
      beats[128+:32] = RULE_SRC_PREFIX;
      beats[391:384] = 8'(RULE_SRC_LEN);
      beats[399:392] = 8'd0;
      beats[415:400] = 16'd0;
      beats[431:416] = 16'd3;
      beats[447:432] = 16'(RULE_DPORT_LOW);
      beats[463:448] = 16'(RULE_DPORT_HIGH);
      beats[471:464] = 8'(RULE_PROTOCOL);
      beats[479] = 1'b1;
      beats[483] = 1'b1;
      send_command(beats, 4, 16'd600, 8'd0, '0);
      stage_insert(RULE_ID, first_rule());
      sweep_table(13);
      beats = '0;
      beats[7:0] = 8'h32;
      send_command(beats, 1, 16'd601, 8'd0, '0);
      apply_commit();
      acl_lookups = 0;
      sweep_table(17);
      checks++;
      if (acl_packets == 0 || acl_packets == acl_lookups) begin
        fail($sformatf(
             "rule %0d matched %0d of %0d lookups of its VRF and family",
             RULE_ID,
             acl_packets,
             acl_lookups
             ));
      end
      $display("gates: rule %0d matched %0d of %0d lookups of its VRF and family", RULE_ID,
               acl_packets, acl_lookups);

      // Read the rule counter twice, the second time empty
      beats = '0;
      beats[7:0] = 8'h40;
      beats[55:40] = 16'(RULE_ID);
      send_command(beats, 1, 16'd602, 8'd0, {
                   48'(acl_packets * PACKET_LENGTH), 32'(acl_packets), 16'd0});
      send_command(beats, 1, 16'd603, 8'd0, '0);
      rule_packets[RULE_ID] = 0;
      end_phase("ACL rule");
    end else begin
      $display("gates: ACL commit in the route build");
      beats = '0;
      beats[7:0] = 8'h32;
      send_command(beats, 1, 16'd600, 8'd6, '0);
      end_phase("ACL commit unsupported");
    end

    // Replace a member, then write one bucket of each group
    $display("gates: ECMP member replace and bucket writes");
    add_route(8, 16'd700);
    replace_member(GROUP, 3, 0, 16'd701, 8'd0);
    sweep_groups();
    check_bucket_reach();
    replace_member(GROUP, 3, 1, 16'd702, NOT_MEMBER);
    replace_member(GROUP, 2, 0, 16'd703, MEMBER_EXISTS);
    short_command(8'h13, {36'd0, 16'd3, 12'(GROUP)}, 1, 16'd704, NOT_MEMBER, 1'b0);
    write_bucket(GROUP, 2, 1, 16'd705);
    sweep_groups();
    check_bucket_reach();
    write_bucket(EMPTY_GROUP, 3, 3, 16'd706);
    sweep_table(31);
    end_phase("ECMP replace and bucket writes");

    if (acl_build) begin

      // Set the tuple of table 1, which is empty, and not of table 0
      $display("gates: ACL tuples");
      expect_register(ACL_STATE, acl_state());
      set_tuple(0, 20'h3_0201, 16'd710, TABLE_BUSY);
      set_tuple(1, 20'h3_C801, 16'd711, BAD_FIELD);
      set_tuple(1, 20'h3_0201, 16'd712, 8'd0);
      expect_register(ACL_TUPLE, 32'd0);
      expect_register(ACL_TUPLE + 12'd4, 32'h0003_0201);
      end_phase("ACL tuples");

      // Stage one rule of each action, then commit them
      $display("gates: ACL rules of every action");
      rule = open_rule(0, 1, 2, DENY);
      rule.src_prefix = 4'b1000;
      rule.src_len = 8'd1;
      rule.dst_prefix = 4'b0100;
      rule.dst_len = 8'd2;
      rule.protocol_any = 1'b0;
      rule.protocol = 8'd6;
      insert_rule(3, rule, 1, 16'd720, 8'd0);
      rule = open_rule(1, 0, 3, REMARK);
      rule.traffic = 3'd7;
      rule.dst_prefix = 4'b0010;
      rule.dst_len = 8'd1;
      insert_rule(6, rule, 0, 16'd721, 8'd0);
      rule = open_rule(1, 0, RULE_RANK, PERMIT);
      rule.src_prefix = 4'b0010;
      rule.src_len = 8'd1;
      rule.dst_len = 8'd1;
      rule.dport_low = 16'd1;
      rule.dport_high = 16'd1;
      insert_rule(2, rule, 0, 16'd722, 8'd0);
      rule = open_rule(0, 0, 1, REDIRECT);
      rule.target_ecmp = 1'b1;
      rule.target = 16'(GROUP);
      rule.priority_any = 1'b0;
      rule.key_priority = 3'd5;
      insert_rule(4, rule, 0, 16'd723, 8'd0);

      // Refuse a present identifier, an empty port range and a rule off its tuple
      insert_rule(RULE_ID, open_rule(0, 0, 1, DENY), 0, 16'd724, RULE_EXISTS);
      rule = open_rule(1, 0, 1, DENY);
      rule.sport_low = 16'd3;
      rule.sport_high = 16'd1;
      insert_rule(ABSENT_RULE, rule, 0, 16'd725, BAD_FIELD);
      insert_rule(ABSENT_RULE, open_rule(0, 0, 1, DENY), 1, 16'd726, BAD_FIELD);
      expect_register(ACL_STATE, acl_state());
      sweep_table(37);
      commit_rules(16'd727);
      action_hits = '{0, 0, 0, 0};
      sweep_table(41);
      check_action_reach();
      end_phase("ACL rules of every action");

      // Stage an insert and a delete, look up, then discard them
      $display("gates: ACL discard");
      insert_rule(ABSENT_RULE, open_rule(1, 0, 3, DENY), 0, 16'd730, 8'd0);
      delete_rule(6, 16'd731, 8'd0);
      expect_register(ACL_STATE, acl_state());
      sweep_table(43);
      discard_rules(16'd732);
      sweep_table(47);
      discard_rules(16'd733);
      commit_rules(16'd734);
      end_phase("ACL discard");

      // Delete two rules, and an insert while it is staged
      $display("gates: ACL rule deletes");
      delete_rule(2, 16'd740, 8'd0);
      delete_rule(2, 16'd741, NOT_FOUND);
      delete_rule(ABSENT_RULE, 16'd742, NOT_FOUND);
      delete_rule(3, 16'd743, 8'd0);
      insert_rule(1, open_rule(0, 0, 3, DENY), 0, 16'd744, 8'd0);
      delete_rule(1, 16'd745, 8'd0);
      expect_register(ACL_STATE, acl_state());
      sweep_table(51);
      commit_rules(16'd746);
      sweep_table(53);
      end_phase("ACL rule deletes");

      // Read the counters of every identifier used
      $display("gates: ACL counters");
      for (int id = 1; id < RULE_IDS; id++) begin
        read_counter(id, 16'(750 + id));
      end
      short_command(8'h40, {40'd0, 16'hFFFF, 8'd0}, 1, 16'd758, BAD_FIELD, 1'b0);
      end_phase("ACL counters");

      // Free every identifier but rule 5
      $display("gates: ACL stage full and table full");
      delete_rule(4, 16'd760, 8'd0);
      delete_rule(6, 16'd761, 8'd0);
      commit_rules(16'd762);

      // Fill the stage with rules of one bucket pair
      for (int id = 0; id < STAGE_DEPTH; id++) begin
        insert_rule(id, crowded_rule(id), CROWDED_TABLE, 16'(763 + id), 8'd0);
      end
      expect_register(ACL_STATE, acl_state());
      insert_rule(ABSENT_RULE, crowded_rule(ABSENT_RULE), CROWDED_TABLE, 16'd767, STAGE_FULL);
      expect_error_log();
      delete_rule(RULE_ID, 16'd768, STAGE_FULL);
      expect_error_log();
      expect_register(ACL_STATE, acl_state());
      sweep_table(65);
      commit_rules(16'd769);

      // Fill the stash, then refuse one rule more
      insert_rule(4, crowded_rule(4), CROWDED_TABLE, 16'd770, 8'd0);
      insert_rule(6, crowded_rule(6), CROWDED_TABLE, 16'd771, 8'd0);
      insert_rule(ABSENT_RULE, crowded_rule(ABSENT_RULE), CROWDED_TABLE, 16'd772, TABLE_FULL);
      expect_error_log();
      expect_register(ACL_STATE, acl_state());
      sweep_table(67);
      commit_rules(16'd773);
      sweep_table(69);

      // Place the refused identifier in the other table
      insert_rule(ABSENT_RULE, open_rule(0, 0, 2, PERMIT), 0, 16'd774, 8'd0);
      commit_rules(16'd775);
      sweep_table(71);

      // Check that every rule decided a lookup, then read the counters
      checks++;
      for (int id = 0; id < RULE_IDS; id++) begin
        if (rule_packets[id] == 0) begin
          fail($sformatf("rule %0d decided no lookup", id));
        end
      end
      for (int id = 0; id < RULE_IDS; id++) begin
        read_counter(id, 16'(780 + id));
      end
      end_phase("ACL stage full and table full");
    end else begin
      $display("gates: ACL commands in the route build");
      short_command(8'h30, '0, 4, 16'd710, UNSUPPORTED, 1'b0);
      short_command(8'h30, '0, 1, 16'd711, UNSUPPORTED, 1'b0);
      short_command(8'h31, {40'd0, 16'(RULE_ID), 8'd0}, 1, 16'd712, UNSUPPORTED, 1'b0);
      short_command(8'h33, '0, 1, 16'd713, UNSUPPORTED, 1'b0);
      short_command(8'h34, '0, 1, 16'd714, UNSUPPORTED, 1'b0);
      short_command(8'h40, {40'd0, 16'(RULE_ID), 8'd0}, 1, 16'd715, UNSUPPORTED, 1'b0);
      expect_register(ACL_STATE, 32'd0);
      expect_register(ACL_TUPLE, 32'd0);
      end_phase("ACL commands unsupported");
    end

    // Error completions against ERR_LOG, ERR_COUNT and the interrupt
    $display("gates: errors and interrupts");
    expect_error_registers();
    write_irq(IRQ_STATUS, 2'b11);
    write_irq(IRQ_ENABLE, 2'b01);
    expect_error_registers();
    short_command(8'h20, '0, 1, 16'd800, 8'd0, 1'b0);
    expect_irq();
    short_command(8'h7F, '0, 1, 16'd801, BAD_OPCODE, 1'b0);
    expect_error_registers();
    write_irq(IRQ_STATUS, 2'b10);
    write_irq(IRQ_STATUS, 2'b01);
    short_command(8'h20, '0, 2, 16'd802, BAD_FRAME, 1'b0);
    raw_route_add(0, 1, 1, 16'd803, BAD_FRAME);
    raw_route_add(1, 1, 3, 16'd804, BAD_FRAME);
    short_command(8'h20, '0, 1, 16'd805, 8'd0, 1'b0);
    raw_route_add(0, 200, 2, 16'd806, BAD_FIELD);
    raw_route_add(1, 200, 2, 16'd807, BAD_FIELD);
    beats = '0;
    beats[7:0] = 8'h02;
    beats[42] = 1'b1;
    beats[50:43] = 8'd2;
    beats[75:68] = 8'd2;
    send_command(beats, 2, 16'd808, BAD_FIELD, '0);
    expect_error_registers();
    write_irq(IRQ_ENABLE, 2'b10);
    write_irq(IRQ_STATUS, 2'b11);
    write_irq(IRQ_ENABLE, 2'b00);
    expect_error_registers();

    // Unmapped and read-only addresses
    expect_read(UNMAPPED, 32'd0, 2'b10);
    write_expect(UNMAPPED, 32'hFFFF_FFFF, 2'b10);
    write_expect(12'h000, 32'd0, 2'b00);
    expect_register(12'h000, 32'h4752_4642);
    sweep_table(57);
    end_phase("errors and interrupts");

    // Key and completion counters
    expect_register(12'h050, keys_accepted[0]);
    expect_register(12'h054, keys_accepted[1]);
    expect_register(12'h058, completions);

    // Offer keys and commands for a while, then reset in the middle
    // The route add and the next-hop write repeat what is installed, so
    // that every result returned before the reset is known.
    $display("gates: reset with keys and commands in flight");
    cpl_tready = 1'b0;
    traffic_beats = '0;
    traffic_beats[7:0] = 8'h01;
    traffic_beats[23:8] = 16'd900;
    traffic_beats[41:32] = 10'(route_vrf[0]);
    traffic_beats[42] = route_family[0][0];
    traffic_beats[50:43] = 8'(route_len[0]);
    traffic_beats[67:52] = 16'(route_target[0]);
    traffic_beats[159:128] = route_prefix[0];
    traffic_beats[263:256] = 8'h10;
    traffic_beats[279:264] = 16'd901;
    traffic_beats[447:384] = 64'(nh_data[0]);
    beat = 0;
    for (int cycle = 0; cycle < TRAFFIC_CYCLES; cycle++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (!key_tvalid[lane]) begin
          key_tdata[lane] = make_key(cycle % 2, lane, cycle * 3 + lane, cycle, cycle % 8);
          queue_expected(lane, key_tdata[lane]);
          key_tvalid[lane] = 1'b1;
        end
      end
      cmd_tvalid = (beat < 4);
      cmd_tdata  = traffic_beats[128*(beat%4)+:128];
      cmd_tlast  = (beat % 2 == 1);
      step();
      if (cmd_fire) begin
        beat++;
      end
    end
    $display("gates: %0d results owed and %0d command beats taken at reset",
             expect_tail[0] - expect_head[0] + expect_tail[1] - expect_head[1], beat);

    // Hold reset with a key, a barrier and an ID read offered
    for (int lane = 0; lane < 2; lane++) begin
      if (!key_tvalid[lane]) begin
        key_tdata[lane] = make_key(lane, 0, lane + 2, 1, 6);
        queue_expected(lane, key_tdata[lane]);
        key_tvalid[lane] = 1'b1;
      end
    end
    rst = 1'b1;
    cmd_tvalid = 1'b1;
    cmd_tdata = {104'd0, 16'd910, 8'h20};
    cmd_tlast = 1'b1;
    araddr = 12'h000;
    arvalid = 1'b1;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      step();
      checks++;
      if (key_fire[0] || key_fire[1] || cmd_fire || ar_fire) begin
        fail($sformatf(
             "transfer taken during reset: keys %b %b, command %b, read %b",
             key_fire[0],
             key_fire[1],
             cmd_fire,
             ar_fire
             ));
      end
    end
    reset_model();
    for (int lane = 0; lane < 2; lane++) begin
      key_tvalid[lane] = 1'b1;
      queue_expected(lane, key_tdata[lane]);
    end

    // First cycle after reset
    rst = 1'b0;
    cpl_tready = 1'b1;
    step();
    checks++;
    if (key_fire[0] || key_fire[1] || cmd_fire || !ar_fire) begin
      fail($sformatf(
           "first cycle after reset: keys %b %b, command %b taken, read %b taken",
           key_fire[0],
           key_fire[1],
           cmd_fire,
           ar_fire
           ));
    end
    arvalid  = 1'b0;
    key_wait = 0;
    while (!r_fire && key_wait < RESULT_LIMIT) begin
      step();
      key_wait++;
    end
    checks++;
    if (!r_fire || rdata_seen !== 32'h4752_4642 || rresp_seen !== 2'b00) begin
      fail($sformatf("ID read %h resp %0d after reset", rdata_seen, rresp_seen));
    end else begin
      $display("gates: ID reads %h at cycle %0d", rdata_seen, cycle_count);
    end

    // The barrier goes in once initialization is done, then the keys
    beats = '0;
    beats[7:0] = 8'h20;
    send_command(beats, 1, 16'd910, 8'd0, '0);
    $display("gates: barrier after reset completed by cycle %0d", cycle_count);
    expect_register(STATUS, 32'h0000_006F);
    key_wait = 0;
    while ((key_tvalid[0] || key_tvalid[1]) && key_wait < RESULT_LIMIT) begin
      step();
      key_wait++;
    end
    checks++;
    if (key_tvalid[0] || key_tvalid[1]) begin
      fail("keys offered across reset not taken");
    end
    drain_results();

    // Every register back at reset, every lookup a miss
    expect_error_registers();
    expect_register(HASH_SEED, 32'd0);
    expect_register(HASH_ROTATE, 32'd0);
    expect_register(ACL_STATE, 32'd0);
    expect_register(ACL_TUPLE + 12'd4, 32'd0);
    sweep_table(61);
    if (acl_build) begin
      read_counter(RULE_ID, 16'd911);
      read_counter(6, 16'd912);
    end

    // Install the first routes again and look them up
    install_table(16'd920, 16'd924, 16'd930);
    sweep_table(63);
    expect_register(LOOKUPS0, keys_accepted[0]);
    expect_register(LOOKUPS1, keys_accepted[1]);
    expect_register(COMMANDS, completions);
    end_phase("reset during traffic");

    // Leave a write and a read waiting for their responses
    $display("gates: reset with register transfers in flight");
    bready = 1'b0;
    rready = 1'b0;
    awaddr = HASH_SEED;
    wdata = STALE_SEED;
    wstrb = 4'hF;
    awvalid = 1'b1;
    wvalid = 1'b1;
    araddr = 12'h000;
    arvalid = 1'b1;
    wait_cycles = 0;
    while ((awvalid || wvalid || arvalid || bvalid !== 1'b1 || rvalid !== 1'b1) &&
           wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
      if (aw_fire) begin
        awvalid = 1'b0;
      end
      if (w_fire) begin
        wvalid = 1'b0;
      end
      if (ar_fire) begin
        arvalid = 1'b0;
      end
    end
    checks++;
    if (awvalid || wvalid || arvalid || bvalid !== 1'b1 || rvalid !== 1'b1) begin
      fail($sformatf(
           "register responses not waiting: aw %b w %b ar %b taken, bvalid %b rvalid %b",
           !awvalid,
           !wvalid,
           !arvalid,
           bvalid,
           rvalid
           ));
    end

    // Offer a write address without data and a second read
    awaddr  = HASH_ROTATE;
    awvalid = 1'b1;
    araddr  = STATUS;
    arvalid = 1'b1;
    repeat (2) begin
      step();
      if (aw_fire) begin
        awvalid = 1'b0;
        $display("gates: write address of 0x%03h taken without data", HASH_ROTATE);
      end
      if (ar_fire) begin
        arvalid = 1'b0;
        $display("gates: second read taken while the first response waits");
      end
    end

    // Assert reset with the responses waiting, and drop every request
    // A master drives its valid signals low in reset, so nothing is offered.
    rst = 1'b1;
    awvalid = 1'b0;
    arvalid = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      step();
      checks++;
      if (bvalid !== 1'b0 || rvalid !== 1'b0) begin
        fail($sformatf("register response valid in reset: bvalid %b rvalid %b", bvalid, rvalid));
      end
    end
    reset_model();

    // Offer write data alone in the first cycle after reset
    rst = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    wdata = FRESH_SEED;
    wstrb = 4'hF;
    wvalid = 1'b1;
    step();
    checks++;
    if (!w_fire || b_fire || r_fire) begin
      fail($sformatf(
           "first cycle after reset: write data taken %b, responses %b %b", w_fire, b_fire, r_fire
           ));
    end
    wvalid = 1'b0;

    // Expect no response until a write address comes
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      step();
      checks++;
      if (b_fire || r_fire) begin
        fail($sformatf(
             "response %b %b after reset with no request, bresp %0d rdata %h",
             b_fire,
             r_fire,
             bresp_seen,
             rdata_seen
             ));
      end
    end

    // Complete the write with its address
    awaddr = HASH_SEED;
    awvalid = 1'b1;
    wait_cycles = 0;
    while (!b_fire && wait_cycles < RESULT_LIMIT) begin
      step();
      wait_cycles++;
      if (aw_fire) begin
        awvalid = 1'b0;
      end
    end
    awvalid = 1'b0;
    checks++;
    if (!b_fire || bresp_seen !== 2'b00) begin
      fail($sformatf("write after reset: response %b resp %0d", b_fire, bresp_seen));
    end
    hash_seed = FRESH_SEED;

    // Read back the registers, then wait for initialization
    expect_register(12'h000, 32'h4752_4642);
    expect_register(HASH_SEED, FRESH_SEED);
    expect_register(HASH_ROTATE, 32'd0);
    wait_cycles = 0;
    do begin
      read_register(STATUS, value, response);
      wait_cycles++;
    end while (value[0] !== 1'b1 && wait_cycles < RESULT_LIMIT);
    checks++;
    if (value[0] !== 1'b1) begin
      fail("initialization not done after the second reset");
    end
    expect_error_registers();
    sweep_table(73);
    expect_register(LOOKUPS0, keys_accepted[0]);
    expect_register(LOOKUPS1, keys_accepted[1]);
    expect_register(COMMANDS, completions);
    end_phase("reset with register transfers in flight");

    $display("gates: %0d checks, %0d errors, %0d cycles", checks, errors, cycle_count);
    if (errors == 0) begin
      $display("gates: PASS");
    end else begin
      $display("gates: FAIL");
    end
    $finish;
  end

endmodule
