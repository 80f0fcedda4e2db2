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
  localparam int RESET_STAGES = 4;
  localparam int IDLE_CYCLES = 8;
  localparam logic [31:0] STALE_SEED = 32'h1234_5678;
  localparam logic [31:0] FRESH_SEED = 32'h0000_0015;
  localparam logic [31:0] STROBED_SEED = 32'hAABB_CCDD;

  // Completion queue
  localparam int CPL_QUEUE = 16;
  localparam int FULL_CYCLES = 200;
  localparam int FULL_QUIET = 50;
  localparam logic [15:0] FULL_TAG = 16'd1000;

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

  `include "gr_fib_gates_model.svh"

  `include "gr_fib_gates_tasks.svh"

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
    int unsigned commands_taken;
    int unsigned last_taken;
    int unsigned completions_seen;
    logic [255:0] full_beats;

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
    $display("gates: register read and keys offered from the first cycle after reset");
    rst = 1'b0;
    checking_x = 1'b1;
    key_tdata[0] = make_key(0, 0, 3, 1, 5);
    key_tdata[1] = make_key(1, 1, 9, 2, 2);
    key_tvalid = '{1'b1, 1'b1};
    queue_expected(0, key_tdata[0]);
    queue_expected(1, key_tdata[1]);
    araddr  = 12'h000;
    arvalid = 1'b1;
    expect_read_at_open("first reset");
    while (!ar_fire && cycle_count < 64) begin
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

    // Refuse completions while next-hop writes are offered in every cycle
    // Each write repeats the installed data of next hop 0, so no lookup changes.
    $display("gates: completion sink stalled for %0d cycles with next-hop writes offered",
             FULL_CYCLES);
    cpl_tready = 1'b0;
    completion_wanted = 1'b1;
    full_beats = '0;
    full_beats[7:0] = 8'h10;
    full_beats[23:8] = FULL_TAG;
    full_beats[191:128] = 64'(nh_data[0]);
    commands_taken = 0;
    last_taken = 0;
    beat = 0;
    for (int cycle = 0; cycle < FULL_CYCLES; cycle++) begin
      cmd_tvalid = 1'b1;
      cmd_tdata  = full_beats[128*beat+:128];
      cmd_tlast  = (beat == 1);
      step();
      if (cmd_fire) begin
        last_taken = cycle;
        if (beat == 1) begin
          commands_taken++;
          full_beats[23:8] = FULL_TAG + 16'(commands_taken);
        end
        beat = 1 - beat;
      end
    end
    checks++;
    if (commands_taken < CPL_QUEUE || last_taken >= FULL_CYCLES - FULL_QUIET) begin
      fail($sformatf(
           "%0d next-hop writes taken with completions refused, the last beat in cycle %0d of %0d",
           commands_taken,
           last_taken,
           FULL_CYCLES
           ));
    end else begin
      $display("gates: %0d next-hop writes taken, the last beat in cycle %0d", commands_taken,
               last_taken);
    end

    // Release the sink, finish the offered write and expect every completion in order
    cpl_tready = 1'b1;
    completions_seen = 0;
    wait_cycles = 0;
    while ((cmd_tvalid || completions_seen < commands_taken) && wait_cycles < DRAIN_LIMIT) begin
      if (cmd_tvalid) begin
        cmd_tdata = full_beats[128*beat+:128];
        cmd_tlast = (beat == 1);
      end
      step();
      wait_cycles++;
      if (cmd_fire) begin
        if (beat == 1) begin
          commands_taken++;
          cmd_tvalid = 1'b0;
          cmd_tlast  = 1'b0;
        end
        beat = 1 - beat;
      end
      if (cpl_fire) begin
        checks++;
        if (cpl_seen !== {96'd0, 8'd0, 8'h10, FULL_TAG + 16'(completions_seen)}) begin
          fail($sformatf("completion %h after the stall, expected next-hop write tag %0d",
                         cpl_seen, FULL_TAG + 16'(completions_seen)));
        end
        completions_seen++;
      end
    end
    completion_wanted = 1'b0;
    irq_status[1] = 1'b1;
    repeat (4) step();
    checks++;
    if (cmd_tvalid || completions_seen != commands_taken) begin
      fail($sformatf("%0d completions for %0d next-hop writes, last write taken %b",
                     completions_seen, commands_taken, !cmd_tvalid));
    end else begin
      $display("gates: %0d completions in order after the stall", completions_seen);
    end
    cmd_tvalid = 1'b0;
    cmd_tlast  = 1'b0;
    end_phase("completion queue full");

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

    // Release reset and expect the read once the reset tree has drained
    rst = 1'b0;
    cpl_tready = 1'b1;
    expect_read_at_open("reset in traffic");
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

    // Offer write data alone from the first cycle after reset
    rst = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    wdata = FRESH_SEED;
    wstrb = 4'hF;
    wvalid = 1'b1;
    step_closed("reset with responses waiting");
    step();
    checks++;
    if (!w_fire || b_fire || r_fire) begin
      fail($sformatf(
           "cycle %0d after reset: write data taken %b, responses %b %b",
           RESET_STAGES,
           w_fire,
           b_fire,
           r_fire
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

    // Read back the registers, then write the middle bytes of HASH_SEED alone
    expect_register(12'h000, 32'h4752_4642);
    expect_register(HASH_SEED, FRESH_SEED);
    expect_register(HASH_ROTATE, 32'd0);
    write_strobed(HASH_SEED, STROBED_SEED, 4'b0110, 2'b00);
    hash_seed = {FRESH_SEED[31:24], STROBED_SEED[23:8], FRESH_SEED[7:0]};
    expect_register(HASH_SEED, hash_seed);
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

    checks++;
    if (timed_results == 0) begin
      fail("no result of the sweeps was timed");
    end
    $display("gates: %0d results of the sweeps after %0d cycles each", timed_results,
             lookup_latency);
    $display("gates: %0d checks, %0d errors, %0d cycles", checks, errors, cycle_count);
    if (errors == 0) begin
      $display("gates: PASS");
    end else begin
      $display("gates: FAIL");
    end
    $finish;
  end

endmodule
