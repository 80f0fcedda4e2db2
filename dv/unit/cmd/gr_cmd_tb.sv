// gr_cmd unit testbench

module gr_cmd_tb
  import gr_pkg::*;
#(
    parameter bit ACL_EN = 1'b0
);

  import "DPI-C" function void gr_tb_exit(input int code);
  import "DPI-C" function int gr_tb_header_beat(
    input int kind,
    input int field0,
    input int field1,
    input int field2,
    input int field3,
    input int field4,
    input int field5,
    input int field6,
    input int beat_index,
    input int word_index
  );
  import "DPI-C" function int gr_tb_header_acl(
    input int kind,
    input int field[24],
    input int beat_index,
    input int word_index
  );

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int DEST_LOCAL = 0;
  localparam int DEST_ROUTE = 1;
  localparam int DEST_NHOP = 2;
  localparam int DEST_ACL = 3;
  localparam int DEST_CNT = 4;
  localparam int CNT_CPL_CYCLES = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int tests_passed = 0;
  int tests_failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      gr_tb_exit(2);
    end
  end

  // Device under test and its surroundings
  logic             cmd_tvalid = 1'b0;
  logic             cmd_tready;
  logic [CMD_W-1:0] cmd_tdata = '0;
  logic             cmd_tlast = 1'b0;
  logic             cpl_tvalid;
  logic             cpl_tready = 1'b0;
  logic [CPL_W-1:0] cpl_tdata;
  logic             s_axil_awvalid = 1'b0;
  logic             s_axil_awready;
  logic [     11:0] s_axil_awaddr = '0;
  logic             s_axil_wvalid = 1'b0;
  logic             s_axil_wready;
  logic [     31:0] s_axil_wdata = '0;
  logic [      3:0] s_axil_wstrb = '0;
  logic             s_axil_bvalid;
  logic             s_axil_bready = 1'b0;
  logic [      1:0] s_axil_bresp;
  logic             s_axil_arvalid = 1'b0;
  logic             s_axil_arready;
  logic [     11:0] s_axil_araddr = '0;
  logic             s_axil_rvalid;
  logic             s_axil_rready = 1'b0;
  logic [     31:0] s_axil_rdata;
  logic [      1:0] s_axil_rresp;
  logic             irq;

  gr_cmd_if route_if ();
  gr_cmd_if nhop_if ();
  gr_cmd_if acl_if ();
  gr_cmd_if cnt_if ();
  gr_csr_if csr_if ();
  gr_epoch_if epoch_if ();

  gr_cmd #(
      .ACL_EN(ACL_EN)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .cmd_tvalid    (cmd_tvalid),
      .cmd_tready    (cmd_tready),
      .cmd_tdata     (cmd_tdata),
      .cmd_tlast     (cmd_tlast),
      .cpl_tvalid    (cpl_tvalid),
      .cpl_tready    (cpl_tready),
      .cpl_tdata     (cpl_tdata),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .route         (route_if.cmd),
      .nhop          (nhop_if.cmd),
      .acl           (acl_if.cmd),
      .cnt           (cnt_if.cmd),
      .csr           (csr_if.csr),
      .epoch         (epoch_if.monitor)
  );

  gr_cmd_tb_engine #(
      .ERROR_CODE(ERR_POOL_FULL)
  ) u_route_engine (
      .clk (clk),
      .rst (rst),
      .port(route_if.engine)
  );

  gr_cmd_tb_engine #(
      .ERROR_CODE(ERR_NOT_MEMBER)
  ) u_nhop_engine (
      .clk (clk),
      .rst (rst),
      .port(nhop_if.engine)
  );

  // Rule and counter engines, which the route build must never reach
  gr_cmd_tb_engine #(
      .ERROR_CODE(ERR_TABLE_FULL)
  ) u_acl_engine (
      .clk (clk),
      .rst (rst),
      .port(acl_if.engine)
  );

  gr_cmd_tb_engine #(
      .ERROR_CODE(ERR_NOT_FOUND)
  ) u_cnt_engine (
      .clk (clk),
      .rst (rst),
      .port(cnt_if.engine)
  );

  // Status driver for the unit-side inputs
  logic                            pool_done = 1'b0;
  logic                            nhop_done = 1'b0;
  logic                            alloc_done = 1'b0;
  logic                            acl_done = 1'b0;
  logic                            cnt_done = 1'b0;
  acl_tuple_t [ACL_TABLES-1:0]     acl_tuple = '0;
  logic                            acl_gen = 1'b0;
  logic [$clog2(ACL_STAGE_DEPTH+1)-1:0] acl_staged = '0;
  logic [RULE_ID_W:0]              acl_rules = '0;
  logic   [ LEVELS-1:0][NODE_AW:0] node_used = '0;
  logic   [ LEVELS-1:0][ RUN_AW:0] run_used = '0;
  logic   [       15:0]            limbo_used = '0;
  logic   [ LEVELS-1:0][     31:0] reserve_level = '0;
  logic   [ EPOCHS-1:0][      7:0] epoch_inflight = '0;
  logic   [EPOCH_W-1:0]            epoch_value = '0;
  logic   [  LANES-1:0]            admit = '0;
  bit                              admit_random = 1'b0;
  longint                          admitted            [LANES];

  assign csr_if.pool_init_done = pool_done;
  assign csr_if.nhop_init_done = nhop_done;
  assign csr_if.alloc_init_done = alloc_done;

  // The route build ties the ACL status high at the top. The ACL state is
  // driven in both builds, so the route build shows that the registers hide it.
  assign csr_if.acl_init_done = ACL_EN ? acl_done : 1'b1;
  assign csr_if.cnt_init_done = ACL_EN ? cnt_done : 1'b1;
  assign csr_if.acl_tuple = acl_tuple;
  assign csr_if.acl_committed_gen = acl_gen;
  assign csr_if.acl_staged = acl_staged;
  assign csr_if.acl_rules = acl_rules;
  assign csr_if.node_used = node_used;
  assign csr_if.run_used = run_used;
  assign csr_if.limbo_used = limbo_used;
  assign csr_if.reserve_level = reserve_level;
  assign csr_if.epoch_inflight = epoch_inflight;
  assign epoch_if.epoch = epoch_value;
  assign epoch_if.admit = admit;
  assign epoch_if.release_valid = '0;
  assign epoch_if.release_epoch = '0;

  always @(negedge clk) begin
    admit <= admit_random ? LANES'($urandom()) : '0;
  end

  always @(posedge clk) begin
    if (rst) begin
      admitted[0] <= 0;
      admitted[1] <= 0;
    end else begin
      admitted[0] <= admitted[0] + longint'(admit[0]);
      admitted[1] <= admitted[1] + longint'(admit[1]);
    end
  end

  // Test bookkeeping
  int errors = 0;
  string test_name = "";

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("  ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  task automatic test_begin(input string name);
    test_name = name;
    errors = 0;
    $display("[cycle %0d] start %s", cycle, name);
  endtask

  task automatic test_end();
    if (errors == 0) begin
      tests_passed++;
      $display("[cycle %0d] pass  %s", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[cycle %0d] FAIL  %s (%0d errors)", cycle, test_name, errors);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Reference model of the command format
  typedef struct {
    int          seq;
    logic [15:0] tag;
    logic [7:0]  opcode;
    error_e      code;
    int          dest;
    bit          barrier;
    cmd_t        cmd;
    bit          dispatched;
    longint      dispatch_cycle;
    bit          returned;
    bit          presented;
    longint      present_cycle;
    cpl_t        engine_cpl;
    bit          completed;
    longint      complete_cycle;
  } record_t;

  typedef struct {
    logic [CMD_W-1:0] data;
    bit               last;
  } beat_t;

  function automatic bit is_known(input logic [7:0] opcode);
    return opcode inside {8'h01, 8'h02, 8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h20, 8'h30, 8'h31,
                          8'h32, 8'h33, 8'h34, 8'h40};
  endfunction

  function automatic bit is_acl(input logic [7:0] opcode);
    return opcode inside {8'h30, 8'h31, 8'h32, 8'h33, 8'h34, 8'h40};
  endfunction

  function automatic int family_max(input bit family);
    return family ? 128 : 32;
  endfunction

  function automatic logic [127:0] model_prefix(input logic [127:0] raw, input bit family,
                                                input int len);
    logic [127:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < 128; bit_index++) begin
      if (family && (bit_index >= 128 - len)) begin
        result[bit_index] = raw[bit_index];
      end
      if (!family && (bit_index < 32) && (bit_index >= 32 - len)) begin
        result[bit_index] = raw[bit_index];
      end
    end
    return result;
  endfunction

  function automatic record_t model(input logic [CMD_W-1:0] beats[$]);
    record_t record;
    logic [127:0] head;
    int need;
    bit bad_field;
    int len;
    int cover_len;
    int index;
    logic [127:0] tail;
    head = beats[0];
    record.seq = 0;
    record.code = ERR_NONE;
    record.barrier = 1'b0;
    record.dispatched = 1'b0;
    record.dispatch_cycle = 0;
    record.returned = 1'b0;
    record.presented = 1'b0;
    record.present_cycle = 0;
    record.engine_cpl = '0;
    record.completed = 1'b0;
    record.complete_cycle = 0;
    record.opcode = head[7:0];
    record.tag = head[23:8];
    record.cmd = '0;
    record.cmd.opcode = opcode_e'(head[7:0]);
    record.cmd.tag = head[23:8];
    record.dest = DEST_LOCAL;
    need = 1;
    bad_field = 1'b0;
    case (head[7:0])
      8'h01, 8'h02: begin
        need = 2;
        len = int'(head[50:43]);
        cover_len = int'(head[75:68]);
        index = int'(head[67:52]);
        bad_field = (len > (head[42] ? 128 : 32)) ||
            ((head[7:0] == 8'h02) && (len > 0) && (cover_len >= len)) ||
            (head[51] && (index >= GROUPS) && !((head[7:0] == 8'h02) && (cover_len == 0)));
        record.cmd.vrf = head[41:32];
        record.cmd.family = head[42];
        record.cmd.len = head[50:43];
        record.cmd.target.ecmp = head[51];
        record.cmd.target.index = head[67:52];
        record.cmd.cover_len = (head[7:0] == 8'h02) ? head[75:68] : '0;
        if (beats.size() > 1) begin
          record.cmd.prefix = model_prefix(beats[1], head[42], len);
        end
        record.dest = DEST_ROUTE;
      end
      8'h10: begin
        need = 2;
        record.cmd.nh_index = head[47:32];
        if (beats.size() > 1) begin
          record.cmd.nh_data = beats[1][63:0];
        end
        record.dest = DEST_NHOP;
      end
      8'h11: begin
        record.cmd.group = head[43:32];
        record.cmd.bucket = head[50:44];
        record.cmd.nh_index = head[66:51];
        record.dest = DEST_NHOP;
      end
      8'h12, 8'h13: begin
        record.cmd.group = head[43:32];
        record.cmd.member = head[59:44];
        record.dest = DEST_NHOP;
      end
      8'h14: begin
        record.cmd.group = head[43:32];
        record.cmd.member = head[59:44];
        record.cmd.member_new = head[75:60];
        record.dest = DEST_NHOP;
      end
      8'h20: record.barrier = 1'b1;
      8'h30: begin
        need = 4;
        record.cmd.acl_table = head[36:32];
        record.cmd.acl_rule.id = head[54:40];
        record.cmd.acl_rule.rank = head[71:56];
        record.cmd.acl_rule.action = acl_action_e'(head[73:72]);
        if (head[73:72] == 2'd2) begin
          record.cmd.acl_rule.target.ecmp = head[74];
          record.cmd.acl_rule.target.index = head[90:75];
        end
        if (head[73:72] == 2'd3) begin
          record.cmd.acl_rule.tclass = head[93:91];
        end
        record.cmd.acl_rule.vrf = head[105:96];
        record.cmd.acl_rule.family = head[106];
        bad_field = head[55] || ((head[73:72] == 2'd2) && head[74] && (32'(head[90:75]) >= GROUPS));
        if (beats.size() >= 4) begin
          tail = beats[3];
          record.cmd.acl_rule.src_len = tail[7:0];
          record.cmd.acl_rule.dst_len = tail[15:8];
          record.cmd.acl_rule.src = model_prefix(beats[1], head[106], int'(tail[7:0]));
          record.cmd.acl_rule.dst = model_prefix(beats[2], head[106], int'(tail[15:8]));
          record.cmd.acl_rule.sport_lo = tail[31:16];
          record.cmd.acl_rule.sport_hi = tail[47:32];
          record.cmd.acl_rule.dport_lo = tail[63:48];
          record.cmd.acl_rule.dport_hi = tail[79:64];
          record.cmd.acl_rule.protocol = tail[87:80];
          record.cmd.acl_rule.protocol_any = tail[88];
          record.cmd.acl_rule.dscp = tail[94:89];
          record.cmd.acl_rule.dscp_any = tail[95];
          record.cmd.acl_rule.prio = tail[98:96];
          record.cmd.acl_rule.prio_any = tail[99];
          bad_field = bad_field || (int'(tail[7:0]) > family_max(head[106])) ||
              (int'(tail[15:8]) > family_max(head[106])) || (tail[31:16] > tail[47:32]) ||
              (tail[63:48] > tail[79:64]);
        end
        record.dest = DEST_ACL;
      end
      8'h31, 8'h40: begin
        record.cmd.acl_rule.id = head[54:40];
        bad_field = head[55];
        record.dest = (head[7:0] == 8'h40) ? DEST_CNT : DEST_ACL;
      end
      8'h32, 8'h33: record.dest = DEST_ACL;
      8'h34: begin
        record.cmd.acl_table = head[36:32];
        record.cmd.acl_tuple.src_len = head[47:40];
        record.cmd.acl_tuple.dst_len = head[55:48];
        record.cmd.acl_tuple.family = head[56];
        record.cmd.acl_tuple.protocol_exact = head[57];
        record.cmd.acl_tuple.sport_exact = head[58];
        record.cmd.acl_tuple.dport_exact = head[59];
        bad_field = (int'(head[47:40]) > family_max(head[56])) ||
            (int'(head[55:48]) > family_max(head[56]));
        record.dest = DEST_ACL;
      end
      default: begin
      end
    endcase

    if (!is_known(head[7:0])) begin
      record.code = ERR_BAD_OPCODE;
    end else if (is_acl(head[7:0]) && !ACL_EN) begin
      record.code = ERR_UNSUPPORTED;
    end else if (beats.size() != need) begin
      record.code = ERR_BAD_FRAME;
    end else if (bad_field) begin
      record.code = ERR_BAD_FIELD;
    end else begin
      record.code = ERR_NONE;
    end
    if (record.code != ERR_NONE) begin
      record.dest = DEST_LOCAL;
      record.barrier = 1'b0;
    end
    return record;
  endfunction

  // Command generation
  int next_seq = 0;
  record_t records[int];
  int seq_of_tag[int];
  int barriers[$];
  beat_t tx_queue[$];
  int route_order[$];
  int nhop_order[$];
  int acl_order[$];
  int cnt_order[$];
  int local_order[$];
  int cpl_count = 0;
  int error_cpl_count = 0;
  int last_dispatch_seq = -1;
  int checked_barrier = -1;

  function automatic logic [15:0] tag_of(input int seq);
    return 16'(seq * 7919 + 16'h3a5c);
  endfunction

  function automatic logic [127:0] random_beat();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Queue one command and record what the model expects of it
  function automatic void send(input logic [CMD_W-1:0] beats[$]);
    record_t record;
    int seq;
    seq = next_seq++;
    beats[0][23:8] = tag_of(seq);
    record = model(beats);
    record.seq = seq;
    records[seq] = record;
    seq_of_tag[int'(record.tag)] = seq;
    if (record.barrier) begin
      barriers.push_back(seq);
    end
    case (record.dest)
      DEST_ROUTE: route_order.push_back(seq);
      DEST_NHOP: nhop_order.push_back(seq);
      DEST_ACL: acl_order.push_back(seq);
      DEST_CNT: cnt_order.push_back(seq);
      default: local_order.push_back(seq);
    endcase
    foreach (beats[index]) begin
      beat_t beat;
      beat.data = beats[index];
      beat.last = (index == beats.size() - 1);
      tx_queue.push_back(beat);
    end
  endfunction

  function automatic logic [127:0] route_head(input logic [7:0] opcode, input bit family,
                                              input int len, input bit ecmp, input int index,
                                              input int cover_len);
    logic [127:0] beat;
    beat = random_beat();
    beat[7:0] = opcode;
    beat[42] = family;
    beat[50:43] = 8'(len);
    beat[51] = ecmp;
    beat[67:52] = 16'(index);
    beat[75:68] = 8'(cover_len);
    return beat;
  endfunction

  function automatic void send_route(input logic [7:0] opcode, input bit family, input int len,
                                     input bit ecmp, input int index, input int cover_len);
    logic [CMD_W-1:0] beats[$];
    beats.push_back(route_head(opcode, family, len, ecmp, index, cover_len));
    beats.push_back(random_beat());
    send(beats);
  endfunction

  function automatic void send_simple(input logic [7:0] opcode, input int extra_beats);
    logic [CMD_W-1:0] beats[$];
    logic [127:0] head;
    head = random_beat();
    head[7:0] = opcode;
    beats.push_back(head);
    repeat (extra_beats) beats.push_back(random_beat());
    send(beats);
  endfunction

  // ACL commands with chosen fields over random beats
  typedef struct {
    int id;
    bit family;
    int src_len;
    int dst_len;
    int action;
    bit ecmp;
    int index;
    int sport_lo;
    int sport_hi;
    int dport_lo;
    int dport_hi;
  } rule_fields_t;

  function automatic rule_fields_t random_rule();
    rule_fields_t rule;
    rule.id = $urandom_range(0, 32767);
    rule.family = 1'($urandom());
    rule.src_len = $urandom_range(0, family_max(rule.family));
    rule.dst_len = $urandom_range(0, family_max(rule.family));
    rule.action = $urandom_range(0, 3);
    rule.ecmp = 1'($urandom());
    rule.index = rule.ecmp ? $urandom_range(0, GROUPS - 1) : $urandom_range(0, 65535);
    rule.sport_lo = $urandom_range(0, 65535);
    rule.sport_hi = $urandom_range(rule.sport_lo, 65535);
    rule.dport_lo = $urandom_range(0, 65535);
    rule.dport_hi = $urandom_range(rule.dport_lo, 65535);
    return rule;
  endfunction

  function automatic void fit_beats(ref logic [CMD_W-1:0] beats[$], input int beat_count);
    while (beats.size() > beat_count) void'(beats.pop_back());
    while (beats.size() < beat_count) beats.push_back(random_beat());
  endfunction

  function automatic void send_acl_insert(input rule_fields_t rule, input int beat_count);
    logic [CMD_W-1:0] beats[$];
    logic [127:0] head;
    logic [127:0] tail;
    head = random_beat();
    head[7:0] = 8'h30;
    head[55:40] = 16'(rule.id);
    head[73:72] = 2'(rule.action);
    head[74] = rule.ecmp;
    head[90:75] = 16'(rule.index);
    head[106] = rule.family;
    tail = random_beat();
    tail[7:0] = 8'(rule.src_len);
    tail[15:8] = 8'(rule.dst_len);
    tail[31:16] = 16'(rule.sport_lo);
    tail[47:32] = 16'(rule.sport_hi);
    tail[63:48] = 16'(rule.dport_lo);
    tail[79:64] = 16'(rule.dport_hi);
    beats.push_back(head);
    beats.push_back(random_beat());
    beats.push_back(random_beat());
    beats.push_back(tail);
    fit_beats(beats, beat_count);
    send(beats);
  endfunction

  // Rule delete and counter read carry an identifier, commit and discard nothing
  function automatic void send_acl_id(input logic [7:0] opcode, input int id,
                                      input int beat_count);
    logic [CMD_W-1:0] beats[$];
    logic [127:0] head;
    head = random_beat();
    head[7:0] = opcode;
    head[55:40] = 16'(id);
    beats.push_back(head);
    fit_beats(beats, beat_count);
    send(beats);
  endfunction

  function automatic void send_acl_tuple(input int table_index, input bit family,
                                         input int src_len, input int dst_len,
                                         input int beat_count);
    logic [CMD_W-1:0] beats[$];
    logic [127:0] head;
    head = random_beat();
    head[7:0] = 8'h34;
    head[36:32] = 5'(table_index);
    head[47:40] = 8'(src_len);
    head[55:48] = 8'(dst_len);
    head[56] = family;
    beats.push_back(head);
    fit_beats(beats, beat_count);
    send(beats);
  endfunction

  function automatic void send_random_acl();
    bit family;
    case ($urandom_range(0, 5))
      0, 1: send_acl_insert(random_rule(), 4);
      2: send_acl_id(8'h31, $urandom_range(0, 32767), 1);
      3: send_acl_id(8'h32 + 8'($urandom_range(0, 1)), $urandom_range(0, 65535), 1);
      4: begin
        family = 1'($urandom());
        send_acl_tuple($urandom_range(0, 31), family, $urandom_range(0, family_max(family)),
                       $urandom_range(0, family_max(family)), 1);
      end
      default: send_acl_id(8'h40, $urandom_range(0, 32767), 1);
    endcase
  endfunction

  // ACL command with one bad field, or an identifier of 32,768 or more
  function automatic void send_bad_acl();
    rule_fields_t rule;
    rule = random_rule();
    case ($urandom_range(0, 6))
      0: rule.id = $urandom_range(32768, 65535);
      1: rule.src_len = $urandom_range(family_max(rule.family) + 1, 255);
      2: rule.dst_len = $urandom_range(family_max(rule.family) + 1, 255);
      3: begin
        rule.sport_hi = $urandom_range(0, 65534);
        rule.sport_lo = $urandom_range(rule.sport_hi + 1, 65535);
      end
      4: begin
        rule.dport_hi = $urandom_range(0, 65534);
        rule.dport_lo = $urandom_range(rule.dport_hi + 1, 65535);
      end
      5: begin
        rule.action = 2;
        rule.ecmp = 1'b1;
        rule.index = $urandom_range(GROUPS, 65535);
      end
      default: begin
        send_acl_id(($urandom_range(0, 1) == 0) ? 8'h31 : 8'h40, $urandom_range(32768, 65535), 1);
        return;
      end
    endcase
    send_acl_insert(rule, 4);
  endfunction

  // Random legal or illegal command
  function automatic void send_random(input int error_percent);
    int choice;
    bit family;
    int len;
    int cover_len;
    bit ecmp;
    int index;
    logic [7:0] opcode;
    choice = $urandom_range(0, 99);
    if (choice < error_percent) begin
      case ($urandom_range(
          0, 7
      ))
        7: send_bad_acl();
        0: begin
          do opcode = 8'($urandom()); while (is_known(opcode));
          send_simple(opcode, $urandom_range(0, 3));
        end
        1: send_simple(8'h01 + 8'($urandom_range(0, 1)), 0);
        2: send_simple(8'h10, 2 + $urandom_range(0, 2));
        3: send_simple(8'h11 + 8'($urandom_range(0, 3)), $urandom_range(1, 3));
        4: send_simple(8'h30 + 8'($urandom_range(0, 4)), $urandom_range(1, 4));
        5: begin
          family = 1'($urandom());
          len = family ? $urandom_range(129, 255) : $urandom_range(33, 255);
          send_route(8'h01, family, len, 1'b0, $urandom_range(0, 65535), 0);
        end
        default: begin
          len = $urandom_range(1, 32);
          send_route(8'h02, 1'b0, len, 1'b0, 5, $urandom_range(len, 255));
        end
      endcase
      return;
    end
    case ($urandom_range(
        0, 11
    ))
      0, 1, 2: begin
        family = 1'($urandom());
        len = family ? $urandom_range(0, 128) : $urandom_range(0, 32);
        ecmp = 1'($urandom());
        index = ecmp ? $urandom_range(0, GROUPS - 1) : $urandom_range(0, 65535);
        if ($urandom_range(0, 1) == 0) begin
          send_route(8'h01, family, len, ecmp, index, $urandom_range(0, 255));
        end else begin
          cover_len = (len == 0) ? $urandom_range(0, 255) : $urandom_range(0, len - 1);
          send_route(8'h02, family, len, ecmp, index, cover_len);
        end
      end
      3, 4: send_simple(8'h10, 1);
      5: send_simple(8'h11, 0);
      6: send_simple(8'h12 + 8'($urandom_range(0, 1)), 0);
      7: send_simple(8'h14, 0);
      8: send_simple(8'h20, 0);
      default: send_random_acl();
    endcase
  endfunction

  // Command stream driver
  int   stream_valid_percent = 100;
  logic cmd_taken = 1'b0;

  always @(negedge clk) begin
    if (rst) begin
      cmd_tvalid <= 1'b0;
    end else if (!(cmd_tvalid && !cmd_taken)) begin
      if ((tx_queue.size() != 0) && ($urandom_range(0, 99) < stream_valid_percent)) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= tx_queue[0].data;
        cmd_tlast  <= tx_queue[0].last;
      end else begin
        cmd_tvalid <= 1'b0;
        cmd_tdata  <= random_beat();
        cmd_tlast  <= 1'($urandom());
      end
    end
  end

  // Drop each beat once the device has taken it
  always @(posedge clk) begin
    cmd_taken <= cmd_tvalid && cmd_tready;
    if (!rst && cmd_tvalid && cmd_tready) begin
      void'(tx_queue.pop_front());
    end
  end

  // Completion sink
  int cpl_ready_percent = 100;

  always @(negedge clk) begin
    cpl_tready <= ($urandom_range(0, 99) < cpl_ready_percent);
  end

  // Engine-side monitor: dispatch order, fields and barrier holds
  task automatic check_dispatch(input int dest, input cmd_t cmd);
    int seq;
    int barrier;
    if (!seq_of_tag.exists(int'(cmd.tag))) begin
      fail($sformatf("dispatch of unknown tag %h", cmd.tag));
      return;
    end
    seq = seq_of_tag[int'(cmd.tag)];
    if (records[seq].dest != dest) begin
      fail($sformatf("seq %0d dispatched to engine %0d, expected %0d", seq, dest, records[seq].dest
           ));
    end
    if (records[seq].dispatched) begin
      fail($sformatf("seq %0d dispatched twice", seq));
    end
    if (cmd !== records[seq].cmd) begin
      fail($sformatf("seq %0d fields %h, expected %h", seq, cmd, records[seq].cmd));
    end
    if (seq <= last_dispatch_seq) begin
      fail($sformatf("seq %0d dispatched after seq %0d", seq, last_dispatch_seq));
    end
    last_dispatch_seq = seq;
    records[seq].dispatched = 1'b1;
    records[seq].dispatch_cycle = cycle;

    // Find the latest barrier ahead of this command
    barrier = -1;
    foreach (barriers[index]) begin
      if (barriers[index] < seq) begin
        barrier = barriers[index];
      end
    end
    if (barrier > checked_barrier) begin
      checked_barrier = barrier;
      for (int earlier = 0; earlier < barrier; earlier++) begin
        if (records.exists(earlier) && (records[earlier].dest != DEST_LOCAL)) begin
          if (!records[earlier].returned) begin
            fail($sformatf(
                 "seq %0d passed barrier %0d before seq %0d completed", seq, barrier, earlier));
          end else if ((records[earlier].engine_cpl.code == ERR_NONE) &&
                       (records[earlier].dest != DEST_CNT) &&
                       (cycle < records[earlier].present_cycle + longint'(DRAIN_CYCLES) + 1)) begin
            fail($sformatf(
                 "seq %0d passed barrier %0d before seq %0d drained", seq, barrier, earlier));
          end
        end
      end
    end
  endtask

  task automatic check_engine_cpl(input int dest, input cpl_t cpl, input bit taken);
    int seq;
    if (!seq_of_tag.exists(int'(cpl.tag))) begin
      fail($sformatf("engine completion with unknown tag %h", cpl.tag));
      return;
    end
    seq = seq_of_tag[int'(cpl.tag)];
    if (!records[seq].presented) begin
      records[seq].presented = 1'b1;
      records[seq].present_cycle = cycle;
    end
    if (taken) begin
      records[seq].returned   = 1'b1;
      records[seq].engine_cpl = cpl;
    end
  endtask

  logic route_cpl_ready_low_seen = 1'b0;
  logic nhop_cpl_ready_low_seen = 1'b0;
  logic acl_cpl_ready_low_seen = 1'b0;
  logic cnt_cpl_ready_low_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst) begin
      if (route_if.cmd_valid && route_if.cmd_ready) begin
        check_dispatch(DEST_ROUTE, route_if.cmd_data);
      end
      if (nhop_if.cmd_valid && nhop_if.cmd_ready) begin
        check_dispatch(DEST_NHOP, nhop_if.cmd_data);
      end
      if (route_if.cpl_valid) begin
        check_engine_cpl(DEST_ROUTE, route_if.cpl_data, route_if.cpl_ready);
        if (!route_if.cpl_ready) begin
          route_cpl_ready_low_seen <= 1'b1;
        end
      end
      if (nhop_if.cpl_valid) begin
        check_engine_cpl(DEST_NHOP, nhop_if.cpl_data, nhop_if.cpl_ready);
        if (!nhop_if.cpl_ready) begin
          nhop_cpl_ready_low_seen <= 1'b1;
        end
      end
      if (acl_if.cmd_valid && acl_if.cmd_ready) begin
        check_dispatch(DEST_ACL, acl_if.cmd_data);
      end
      if (cnt_if.cmd_valid && cnt_if.cmd_ready) begin
        check_dispatch(DEST_CNT, cnt_if.cmd_data);
      end
      if (acl_if.cpl_valid) begin
        check_engine_cpl(DEST_ACL, acl_if.cpl_data, acl_if.cpl_ready);
        if (!acl_if.cpl_ready) begin
          acl_cpl_ready_low_seen <= 1'b1;
        end
      end
      if (cnt_if.cpl_valid) begin
        check_engine_cpl(DEST_CNT, cnt_if.cpl_data, cnt_if.cpl_ready);
        if (!cnt_if.cpl_ready) begin
          cnt_cpl_ready_low_seen <= 1'b1;
        end
      end
    end
  end

  // Completion monitor: codes, order, drain wait and barrier completion
  longint last_latency = 0;

  task automatic check_completion(input cpl_t cpl);
    int seq;
    int expected;
    if (!seq_of_tag.exists(int'(cpl.tag))) begin
      fail($sformatf("completion with unknown tag %h", cpl.tag));
      return;
    end
    seq = seq_of_tag[int'(cpl.tag)];
    if (records[seq].completed) begin
      fail($sformatf("second completion for seq %0d", seq));
      return;
    end
    records[seq].completed = 1'b1;
    records[seq].complete_cycle = cycle;
    cpl_count++;
    if (cpl.code != ERR_NONE) begin
      error_cpl_count++;
    end
    if (cpl.opcode != opcode_e'(records[seq].opcode)) begin
      fail($sformatf("seq %0d opcode %h, expected %h", seq, cpl.opcode, records[seq].opcode));
    end

    case (records[seq].dest)
      DEST_ROUTE, DEST_NHOP, DEST_ACL, DEST_CNT: begin
        case (records[seq].dest)
          DEST_ROUTE: expected = (route_order.size() != 0) ? route_order.pop_front() : -1;
          DEST_NHOP: expected = (nhop_order.size() != 0) ? nhop_order.pop_front() : -1;
          DEST_ACL: expected = (acl_order.size() != 0) ? acl_order.pop_front() : -1;
          default: expected = (cnt_order.size() != 0) ? cnt_order.pop_front() : -1;
        endcase
        if (expected != seq) begin
          fail($sformatf(
               "engine %0d completed seq %0d, expected seq %0d", records[seq].dest, seq, expected));
        end
        if (!records[seq].returned) begin
          fail($sformatf("seq %0d completed before its engine returned it", seq));
        end else begin
          if (cpl !== records[seq].engine_cpl) begin
            fail($sformatf(
                 "seq %0d completion %h, engine gave %h", seq, cpl, records[seq].engine_cpl));
          end
          last_latency = cycle - records[seq].present_cycle;
          if ((cpl.code == ERR_NONE) && (records[seq].dest != DEST_CNT) &&
              (last_latency < longint'(DRAIN_CYCLES) + 1)) begin
            fail($sformatf(
                 "seq %0d left after %0d cycles, drain needs %0d",
                 seq,
                 last_latency,
                 DRAIN_CYCLES + 1
                 ));
          end
        end
      end
      default: begin
        expected = (local_order.size() != 0) ? local_order.pop_front() : -1;
        if (expected != seq) begin
          fail($sformatf("local completion seq %0d, expected seq %0d", seq, expected));
        end
        if ((cpl.code != records[seq].code) || (cpl.data != '0) || (cpl.level != '0) ||
            cpl.no_change) begin
          fail($sformatf("seq %0d completion %h, expected code %0d", seq, cpl, records[seq].code));
        end
        if (records[seq].barrier) begin
          for (int earlier = 0; earlier < seq; earlier++) begin
            if (records.exists(earlier) && !records[earlier].completed) begin
              fail($sformatf("barrier seq %0d completed before seq %0d", seq, earlier));
            end
          end
        end
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst && cpl_tvalid && cpl_tready) begin
      check_completion(cpl_t'(cpl_tdata));
    end
  end

  // Wait until every queued command has completed
  task automatic drain_all(input int limit);
    int waited;
    waited = 0;
    while (((tx_queue.size() != 0) || (route_order.size() != 0) || (nhop_order.size() != 0) ||
            (acl_order.size() != 0) || (cnt_order.size() != 0) || (local_order.size() != 0)) &&
           (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "timeout: %0d beats, %0d route, %0d nhop, %0d acl, %0d cnt, %0d local outstanding",
           tx_queue.size(),
           route_order.size(),
           nhop_order.size(),
           acl_order.size(),
           cnt_order.size(),
           local_order.size()
           ));
    end
    wait_cycles(4);
  endtask

  // AXI4-Lite master
  logic aw_taken = 1'b0;
  logic w_taken = 1'b0;
  logic ar_taken = 1'b0;
  logic b_taken = 1'b0;
  logic r_taken = 1'b0;
  logic [1:0] b_resp_seen;
  logic [31:0] r_data_seen;
  logic [1:0] r_resp_seen;

  always @(posedge clk) begin
    aw_taken <= s_axil_awvalid && s_axil_awready;
    w_taken <= s_axil_wvalid && s_axil_wready;
    ar_taken <= s_axil_arvalid && s_axil_arready;
    b_taken <= s_axil_bvalid && s_axil_bready;
    r_taken <= s_axil_rvalid && s_axil_rready;
    b_resp_seen <= s_axil_bresp;
    r_data_seen <= s_axil_rdata;
    r_resp_seen <= s_axil_rresp;
  end

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int w_delay;
    aw_done = 1'b0;
    w_done  = 1'b0;
    w_delay = $urandom_range(0, 2);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    while (!(aw_done && w_done)) begin
      if ((w_delay == 0) && !w_done) begin
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strobe;
      end
      w_delay--;
      @(negedge clk);
      if (aw_taken) begin
        aw_done = 1'b1;
        s_axil_awvalid = 1'b0;
      end
      if (w_taken) begin
        w_done = 1'b1;
        s_axil_wvalid = 1'b0;
      end
    end
    s_axil_bready = 1'b1;
    do @(negedge clk); while (!b_taken);
    s_axil_bready = 1'b0;
    resp = b_resp_seen;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(negedge clk); while (!ar_taken);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = ($urandom_range(0, 1) == 1);
    while (!r_taken) begin
      @(negedge clk);
      if (!r_taken) begin
        s_axil_rready = 1'b1;
      end
    end
    s_axil_rready = 1'b0;
    data = r_data_seen;
    resp = r_resp_seen;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if ((data !== expected) || (resp !== expected_resp)) begin
      fail($sformatf(
           "read %03h gave %08h resp %0d, expected %08h resp %0d",
           addr,
           data,
           resp,
           expected,
           expected_resp
           ));
    end
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, input logic [1:0] expected_resp);
    logic [1:0] resp;
    axil_write(addr, data, strobe, resp);
    if (resp !== expected_resp) begin
      fail($sformatf("write %03h gave resp %0d, expected %0d", addr, resp, expected_resp));
    end
  endtask

  // Reset and initialization
  task automatic clear_model();
    records.delete();
    seq_of_tag.delete();
    barriers.delete();
    tx_queue.delete();
    route_order.delete();
    nhop_order.delete();
    acl_order.delete();
    cnt_order.delete();
    local_order.delete();
    cpl_count = 0;
    error_cpl_count = 0;
    last_dispatch_seq = -1;
    checked_barrier = -1;
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst = 1'b1;
    pool_done = 1'b0;
    nhop_done = 1'b0;
    alloc_done = 1'b0;
    acl_done = 1'b0;
    cnt_done = 1'b0;
    repeat (length) @(negedge clk);
    clear_model();
    rst = 1'b0;
  endtask

  task automatic finish_init();
    @(negedge clk);
    pool_done  = 1'b1;
    nhop_done  = 1'b1;
    alloc_done = 1'b1;
    acl_done   = 1'b1;
    cnt_done   = 1'b1;
    wait_cycles(2);
  endtask

  // STATUS bits 5 and 6 read 1 in the route build from the start
  function automatic logic [31:0] status_value(input logic [31:0] route_bits);
    return route_bits | (ACL_EN ? 32'h0 : 32'h60);
  endfunction

  function automatic logic [31:0] build_value();
    return {8'(V4_LEVELS), 8'(STRIDE), 8'(LEVELS), 7'd0, ACL_EN};
  endfunction

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    test_begin("reset values and initialization");
    expect_read(12'h000, 32'h4752_4642, RESP_OKAY);
    expect_read(12'h004, 32'h0001_0000, RESP_OKAY);
    expect_read(12'h008, build_value(), RESP_OKAY);
    expect_read(12'h00C, {8'(BUCKET_W), 8'(VRF_W), 8'(GROUP_W), 8'(NH_W)}, RESP_OKAY);
    expect_read(12'h010, status_value(32'h0), RESP_OKAY);
    expect_read(12'h014, 32'h0, RESP_OKAY);
    expect_read(12'h018, 32'h0, RESP_OKAY);
    expect_read(12'h020, 32'h0, RESP_OKAY);
    expect_read(12'h024, 32'h0, RESP_OKAY);
    expect_read(12'h030, 32'h0, RESP_OKAY);
    expect_read(12'h034, 32'h0, RESP_OKAY);
    expect_read(12'h050, 32'h0, RESP_OKAY);
    expect_read(12'h054, 32'h0, RESP_OKAY);
    expect_read(12'h058, 32'h0, RESP_OKAY);
    if ((csr_if.hash_seed !== '0) || (csr_if.hash_rotate !== '0)) begin
      fail("hash configuration not zero after reset");
    end

    // Queue a command before initialization; it must wait
    send_simple(8'h20, 0);
    @(negedge clk);
    pool_done = 1'b1;
    wait_cycles(3);
    expect_read(12'h010, status_value(32'h2), RESP_OKAY);
    nhop_done = 1'b1;
    wait_cycles(3);
    expect_read(12'h010, status_value(32'h6), RESP_OKAY);
    if ((tx_queue.size() != 1) || csr_if.init_done) begin
      fail("command taken or init_done set before initialization finished");
    end
    @(negedge clk);
    alloc_done = 1'b1;

    // The ACL build also waits for the ACL slots and the rule counters
    if (ACL_EN) begin
      wait_cycles(3);
      expect_read(12'h010, 32'he, RESP_OKAY);
      acl_done = 1'b1;
      wait_cycles(3);
      expect_read(12'h010, 32'h2e, RESP_OKAY);
      if ((tx_queue.size() != 1) || csr_if.init_done) begin
        fail("command taken or init_done set before the rule counters were cleared");
      end
      @(negedge clk);
      cnt_done = 1'b1;
    end
    @(negedge clk);
    if (csr_if.init_done !== 1'b1) begin
      fail("init_done not set one cycle after the last unit finished");
    end
    drain_all(200);
    axil_read(12'h010, data, resp);
    if ((data[3:0] !== 4'hf) || (data[6:5] !== 2'b11)) begin
      fail($sformatf("STATUS %08h after initialization", data));
    end
    test_end();
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    test_begin("register access");

    // Read-write registers with byte strobes
    expect_write(12'h030, 32'hdead_beef, 4'hf, RESP_OKAY);
    expect_read(12'h030, 32'hdead_beef, RESP_OKAY);
    expect_write(12'h030, 32'h1122_3344, 4'b0101, RESP_OKAY);
    expect_read(12'h030, 32'hde22_be44, RESP_OKAY);
    if (csr_if.hash_seed !== 32'hde22_be44) begin
      fail("hash_seed output does not follow the register");
    end
    expect_write(12'h034, 32'hffff_ffff, 4'hf, RESP_OKAY);
    expect_read(12'h034, 32'h1f, RESP_OKAY);
    expect_write(12'h034, 32'h0000_0003, 4'b1110, RESP_OKAY);
    expect_read(12'h034, 32'h1f, RESP_OKAY);
    expect_write(12'h034, 32'h0000_0006, 4'b0001, RESP_OKAY);
    if (csr_if.hash_rotate !== 5'h06) begin
      fail("hash_rotate output does not follow the register");
    end
    expect_write(12'h024, 32'hffff_ffff, 4'hf, RESP_OKAY);
    expect_read(12'h024, 32'h3, RESP_OKAY);
    expect_write(12'h024, 32'h0, 4'hf, RESP_OKAY);

    // Read-only registers ignore writes
    expect_write(12'h000, 32'h0, 4'hf, RESP_OKAY);
    expect_read(12'h000, 32'h4752_4642, RESP_OKAY);
    expect_write(12'h018, 32'h55, 4'hf, RESP_OKAY);
    expect_read(12'h018, 32'h0, RESP_OKAY);

    // Unmapped addresses
    expect_read(12'h01C, 32'h0, RESP_SLVERR);
    expect_read(12'h05C, 32'h0, RESP_SLVERR);
    expect_read(12'h0FC, 32'h0, RESP_SLVERR);
    expect_read(12'h180 + 12'(4 * LEVELS), 32'h0, RESP_SLVERR);
    expect_read(12'h280, 32'h0, RESP_SLVERR);
    expect_read(12'hFFC, 32'h0, RESP_SLVERR);
    expect_write(12'h028, 32'hffff_ffff, 4'hf, RESP_SLVERR);
    expect_write(12'h300, 32'hffff_ffff, 4'hf, RESP_SLVERR);
    expect_write(12'hFFC, 32'hffff_ffff, 4'hf, RESP_SLVERR);
    expect_read(12'h030, 32'hde22_be44, RESP_OKAY);

    // Status values from the units
    for (int level = 0; level < LEVELS; level++) begin
      node_used[level] = (NODE_AW + 1)'($urandom());
      run_used[level]  = (RUN_AW + 1)'($urandom());
    end
    limbo_used  = 16'($urandom());
    epoch_value = 3'($urandom());
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      epoch_inflight[epoch] = 8'($urandom());
    end
    for (int level = 0; level < LEVELS; level++) begin
      reserve_level[level] = $urandom();
    end
    for (int level = 0; level < LEVELS; level++) begin
      expect_read(12'h100 + 12'(8 * level), 32'(node_used[level]), RESP_OKAY);
      expect_read(12'h104 + 12'(8 * level), 32'(run_used[level]), RESP_OKAY);
      expect_read(12'h180 + 12'(4 * level), reserve_level[level], RESP_OKAY);
    end
    expect_write(12'h180, 32'h0, 4'hf, RESP_OKAY);
    expect_read(12'h180, reserve_level[0], RESP_OKAY);
    expect_read(12'h040, {limbo_used, 13'd0, epoch_value}, RESP_OKAY);
    expect_read(12'h044, {epoch_inflight[3], epoch_inflight[2], epoch_inflight[1], epoch_inflight[0]
                }, RESP_OKAY);
    expect_read(12'h048, {epoch_inflight[7], epoch_inflight[6], epoch_inflight[5], epoch_inflight[4]
                }, RESP_OKAY);

    // ACL tuples and state are read-only and read 0 in the route build
    for (int table_index = 0; table_index < ACL_TABLES; table_index++) begin
      acl_tuple[table_index] = acl_tuple_t'($urandom());
    end
    acl_gen = 1'b1;
    acl_staged = 7'd64;
    acl_rules = 16'h8000;
    for (int tuple = 0; tuple < 32; tuple += 5) begin
      expect_write(12'h200 + 12'(4 * tuple), 32'h1234_5600 + 32'(tuple), 4'hf, RESP_OKAY);
    end
    expect_write(12'h060, 32'hffff_ffff, 4'hf, RESP_OKAY);
    for (int tuple = 0; tuple < 32; tuple++) begin
      logic [31:0] expected;
      expected = '0;
      if (ACL_EN) begin
        expected[7:0] = 8'(acl_tuple[tuple].src_len);
        expected[15:8] = 8'(acl_tuple[tuple].dst_len);
        expected[16] = acl_tuple[tuple].family;
        expected[17] = acl_tuple[tuple].protocol_exact;
        expected[18] = acl_tuple[tuple].sport_exact;
        expected[19] = acl_tuple[tuple].dport_exact;
      end
      expect_read(12'h200 + 12'(4 * tuple), expected, RESP_OKAY);
    end
    expect_read(12'h060, ACL_EN ? 32'h8000_4001 : 32'h0, RESP_OKAY);
    acl_gen = 1'b0;
    acl_staged = 7'd3;
    acl_rules = 16'd1234;
    expect_read(12'h060, ACL_EN ? {16'd1234, 8'd3, 8'd0} : 32'h0, RESP_OKAY);
    expect_read(12'h064, 32'h0, RESP_SLVERR);
    acl_tuple = '0;
    acl_rules = '0;
    acl_staged = '0;
    test_end();
  endtask

  task automatic test_decode();
    test_begin("decode and dispatch of every opcode");
    u_route_engine.error_percent = 0;
    u_nhop_engine.error_percent  = 0;
    send_route(8'h01, 1'b0, 24, 1'b0, 'h1234, 0);
    send_route(8'h01, 1'b0, 32, 1'b1, GROUPS - 1, 0);
    send_route(8'h01, 1'b1, 48, 1'b0, 'hffff, 0);
    send_route(8'h01, 1'b1, 128, 1'b1, 7, 0);
    send_route(8'h01, 1'b0, 0, 1'b0, 9, 0);
    send_route(8'h02, 1'b0, 16, 1'b0, 3, 8);
    send_route(8'h02, 1'b1, 64, 1'b1, 100, 63);
    send_route(8'h02, 1'b1, 0, 1'b0, 3, 200);
    send_simple(8'h10, 1);
    send_simple(8'h11, 0);
    send_simple(8'h12, 0);
    send_simple(8'h13, 0);
    send_simple(8'h14, 0);
    send_simple(8'h20, 0);
    drain_all(5000);
    test_end();
  endtask

  task automatic test_local_errors();
    logic [7:0] opcode;
    test_begin("local error completions and resynchronization");

    // Unknown opcodes of several lengths, each followed by a good command
    for (int length = 0; length < 4; length++) begin
      do opcode = 8'($urandom()); while (is_known(opcode));
      send_simple(opcode, length);
      send_simple(8'h12, 0);
    end
    send_simple(8'h00, 0);
    send_simple(8'hff, 2);

    // Short frames
    send_simple(8'h01, 0);
    send_simple(8'h02, 0);
    send_simple(8'h10, 0);
    send_simple(8'h20, 0);

    // Long frames
    send_simple(8'h10, 2);
    send_simple(8'h10, 4);
    send_simple(8'h11, 1);
    send_simple(8'h14, 3);
    send_simple(8'h20, 2);
    begin
      logic [CMD_W-1:0] beats[$];
      beats.push_back(route_head(8'h01, 1'b0, 8, 1'b0, 1, 0));
      repeat (3) beats.push_back(random_beat());
      send(beats);
    end
    send_simple(8'h13, 0);

    // Bad fields, and the legal values next to them
    send_route(8'h01, 1'b0, 33, 1'b0, 1, 0);
    send_route(8'h01, 1'b0, 32, 1'b0, 1, 0);
    send_route(8'h01, 1'b1, 129, 1'b0, 1, 0);
    send_route(8'h01, 1'b1, 255, 1'b0, 1, 0);
    send_route(8'h01, 1'b1, 128, 1'b0, 1, 0);
    send_route(8'h02, 1'b0, 20, 1'b0, 1, 20);
    send_route(8'h02, 1'b0, 20, 1'b0, 1, 21);
    send_route(8'h02, 1'b0, 20, 1'b0, 1, 19);
    send_route(8'h02, 1'b1, 0, 1'b0, 1, 0);
    send_route(8'h02, 1'b1, 1, 1'b0, 1, 1);
    send_route(8'h01, 1'b0, 16, 1'b1, GROUPS, 0);
    send_route(8'h02, 1'b1, 16, 1'b1, 'hffff, 0);
    send_route(8'h01, 1'b0, 16, 1'b1, GROUPS - 1, 0);
    send_route(8'h01, 1'b0, 16, 1'b0, 'hffff, 0);

    // Check precedence: framing beats a bad field, opcode beats framing
    begin
      logic [CMD_W-1:0] beats[$];
      beats.push_back(route_head(8'h01, 1'b0, 40, 1'b0, 1, 0));
      send(beats);
    end

    // ACL commands of every length: unsupported in the route build
    for (int length = 0; length < 5; length++) begin
      send_acl_insert(random_rule(), length + 1);
      send_acl_id(8'h31, $urandom_range(0, 32767), length + 1);
      send_acl_id(8'h32, $urandom_range(0, 65535), length + 1);
      send_acl_id(8'h33, $urandom_range(0, 65535), length + 1);
      send_acl_tuple($urandom_range(0, 31), 1'b0, 32, 0, length + 1);
      send_acl_id(8'h40, $urandom_range(0, 32767), length + 1);
      send_simple(8'h11, 0);
    end
    drain_all(20000);

    // The error count and log follow the last error completion
    begin
      int expected_errors;
      int last_error;
      expected_errors = 0;
      last_error = -1;
      foreach (records[seq]) begin
        if (records[seq].code != ERR_NONE) begin
          expected_errors++;
          last_error = seq;
        end
      end
      expect_read(12'h018, 32'(expected_errors), RESP_OKAY);
      if (last_error >= 0) begin
        expect_read(
            12'h014, {
            records[last_error].tag, records[last_error].opcode, 8'(records[last_error].code)},
            RESP_OKAY);
      end
      expect_read(12'h020, 32'h3, RESP_OKAY);
      if (error_cpl_count != expected_errors) begin
        fail($sformatf(
             "%0d error completions seen, model expects %0d", error_cpl_count, expected_errors));
      end
      $display("  %0d commands, %0d error completions", cpl_count, error_cpl_count);
    end
    test_end();
  endtask

  // Field limits of the ACL commands, each beside its legal neighbour
  task automatic test_acl_decode();
    rule_fields_t rule;
    test_begin("ACL field checks and dispatch");
    u_acl_engine.error_percent = 0;
    u_cnt_engine.error_percent = 0;

    // Rule and counter identifiers
    rule = random_rule();
    rule.id = 32767;
    send_acl_insert(rule, 4);
    rule.id = 32768;
    send_acl_insert(rule, 4);
    rule.id = 65535;
    send_acl_insert(rule, 4);
    send_acl_id(8'h31, 0, 1);
    send_acl_id(8'h31, 32767, 1);
    send_acl_id(8'h31, 32768, 1);
    send_acl_id(8'h40, 32767, 1);
    send_acl_id(8'h40, 32768, 1);
    send_acl_id(8'h40, 65535, 1);

    // Prefix lengths against the family maximum
    for (int family = 0; family < 2; family++) begin
      rule = random_rule();
      rule.family = 1'(family);
      rule.src_len = family_max(rule.family);
      rule.dst_len = family_max(rule.family);
      send_acl_insert(rule, 4);
      rule.src_len = family_max(rule.family) + 1;
      send_acl_insert(rule, 4);
      rule.src_len = 0;
      rule.dst_len = family_max(rule.family) + 1;
      send_acl_insert(rule, 4);
      rule.dst_len = 255;
      send_acl_insert(rule, 4);
      send_acl_tuple(family * 31, 1'(family), family_max(1'(family)), 0, 1);
      send_acl_tuple(7, 1'(family), family_max(1'(family)) + 1, 0, 1);
      send_acl_tuple(8, 1'(family), 0, family_max(1'(family)) + 1, 1);
      send_acl_tuple(9, 1'(family), 0, family_max(1'(family)), 1);
    end

    // Port ranges
    rule = random_rule();
    rule.sport_lo = 80;
    rule.sport_hi = 80;
    rule.dport_lo = 0;
    rule.dport_hi = 65535;
    send_acl_insert(rule, 4);
    rule.sport_lo = 81;
    send_acl_insert(rule, 4);
    rule.sport_lo = 0;
    rule.dport_lo = 65535;
    rule.dport_hi = 65534;
    send_acl_insert(rule, 4);

    // Redirect targets; the target is ignored for other actions
    rule = random_rule();
    rule.action = 2;
    rule.ecmp = 1'b1;
    rule.index = GROUPS - 1;
    send_acl_insert(rule, 4);
    rule.index = GROUPS;
    send_acl_insert(rule, 4);
    rule.ecmp = 1'b0;
    rule.index = 65535;
    send_acl_insert(rule, 4);
    for (int action = 0; action < 4; action++) begin
      rule.action = action;
      rule.ecmp = 1'b1;
      rule.index = 65535;
      send_acl_insert(rule, 4);
    end

    // Framing beats a bad field
    rule.id = 40000;
    send_acl_insert(rule, 3);
    send_acl_id(8'h40, 40000, 2);

    // Commit, discard and a mix of legal commands to both engines
    send_acl_id(8'h32, 0, 1);
    send_acl_id(8'h33, 0, 1);
    repeat (40) send_random_acl();
    drain_all(20000);
    $display("  %0d commands, %0d error completions", cpl_count, error_cpl_count);
    test_end();
  endtask

  task automatic test_drain();
    longint measured;
    test_begin("drain wait");
    u_route_engine.ready_percent = 100;
    u_nhop_engine.ready_percent = 100;
    u_route_engine.latency_min = 5;
    u_route_engine.latency_max = 5;
    u_nhop_engine.latency_min = 5;
    u_nhop_engine.latency_max = 5;
    cpl_ready_percent = 100;

    // Successful next-hop write
    send_simple(8'h10, 1);
    drain_all(1000);
    measured = last_latency;
    $display("  next-hop write: completion %0d cycles after the engine presented it", measured);
    if (measured != longint'(DRAIN_CYCLES) + 1) begin
      fail($sformatf("next-hop drain %0d cycles, expected %0d", measured, longint'(DRAIN_CYCLES) + 1
           ));
    end

    // Successful route add
    send_route(8'h01, 1'b1, 64, 1'b0, 77, 0);
    drain_all(1000);
    measured = last_latency;
    $display("  route add: completion %0d cycles after the engine presented it", measured);
    if (measured != longint'(DRAIN_CYCLES) + 1) begin
      fail($sformatf("route drain %0d cycles, expected %0d", measured, longint'(DRAIN_CYCLES) + 1));
    end

    // The rule engine waits like the others, counter reads do not
    if (ACL_EN) begin
      u_acl_engine.ready_percent = 100;
      u_cnt_engine.ready_percent = 100;
      u_acl_engine.latency_min = 5;
      u_acl_engine.latency_max = 5;
      u_cnt_engine.latency_min = 5;
      u_cnt_engine.latency_max = 5;
      send_acl_id(8'h32, 0, 1);
      drain_all(1000);
      measured = last_latency;
      $display("  ACL commit: completion %0d cycles after the engine presented it", measured);
      if (measured != longint'(DRAIN_CYCLES) + 1) begin
        fail($sformatf("ACL drain %0d cycles, expected %0d", measured, longint'(DRAIN_CYCLES) + 1));
      end
      send_acl_id(8'h40, 12345, 1);
      drain_all(1000);
      measured = last_latency;
      $display("  counter read: completion %0d cycles after the engine presented it", measured);
      if (measured != longint'(CNT_CPL_CYCLES)) begin
        fail($sformatf("counter read took %0d cycles, expected %0d", measured, CNT_CPL_CYCLES));
      end
    end

    // Engine error skips the wait
    u_route_engine.error_percent = 100;
    send_route(8'h01, 1'b0, 8, 1'b0, 77, 0);
    drain_all(1000);
    measured = last_latency;
    $display("  route error: completion %0d cycles after the engine presented it", measured);
    if (measured != 2) begin
      fail($sformatf("engine error took %0d cycles, expected 2", measured));
    end
    u_route_engine.error_percent = 0;

    // Error behind a successful completion keeps engine order
    u_nhop_engine.latency_min = 1;
    u_nhop_engine.latency_max = 1;
    begin
      int first;
      first = next_seq;
      send_simple(8'h12, 0);
      while (!records[first].dispatched) @(negedge clk);
    end
    u_nhop_engine.error_percent = 100;
    send_simple(8'h13, 0);
    drain_all(1000);
    u_nhop_engine.error_percent = 0;
    test_end();
  endtask

  task automatic test_barrier();
    int barrier_seq;
    test_begin("barrier holds later commands");
    u_route_engine.latency_min = 100;
    u_route_engine.latency_max = 300;
    u_nhop_engine.latency_min = 20;
    u_nhop_engine.latency_max = 60;
    u_route_engine.ready_percent = 60;
    u_nhop_engine.ready_percent = 60;
    u_acl_engine.latency_min = 100;
    u_acl_engine.latency_max = 400;
    u_cnt_engine.latency_min = 1;
    u_cnt_engine.latency_max = 16;
    u_acl_engine.ready_percent = 60;
    u_cnt_engine.ready_percent = 60;
    for (int round = 0; round < 6; round++) begin
      repeat (3) send_route(8'h01, 1'b0, 24, 1'b0, 1, 0);
      repeat (3) send_simple(8'h10, 1);
      send_acl_insert(random_rule(), 4);
      send_acl_id(8'h32, 0, 1);
      send_acl_id(8'h40, $urandom_range(0, 32767), 1);
      send_simple(8'h99, 0);
      barrier_seq = next_seq;
      send_simple(8'h20, 0);
      send_simple(8'h11, 0);
      send_route(8'h02, 1'b0, 24, 1'b0, 1, 0);
      send_acl_id(8'h31, $urandom_range(0, 32767), 1);
    end

    // A barrier behind a lone rule command waits for it alone
    send_acl_id(8'h33, 0, 1);
    barrier_seq = next_seq;
    send_simple(8'h20, 0);
    send_acl_id(8'h40, 1, 1);
    send_acl_id(8'h40, 2, 1);
    barrier_seq = next_seq;
    send_simple(8'h20, 0);
    send_simple(8'h12, 0);
    drain_all(50000);
    if (checked_barrier < barrier_seq) begin
      fail("no command was dispatched behind the last barrier");
    end
    test_end();
  endtask

  task automatic test_cpl_full();
    int start_count;
    int start_seq;
    bit cmd_stalled;
    test_begin("completion queue full");
    start_count = cpl_count;
    start_seq = next_seq;
    u_route_engine.latency_min = 1;
    u_route_engine.latency_max = 4;
    u_nhop_engine.latency_min = 1;
    u_nhop_engine.latency_max = 4;
    u_route_engine.ready_percent = 100;
    u_nhop_engine.ready_percent = 100;
    u_acl_engine.latency_min = 1;
    u_acl_engine.latency_max = 4;
    u_cnt_engine.latency_min = 1;
    u_cnt_engine.latency_max = 4;
    u_acl_engine.ready_percent = 100;
    u_cnt_engine.ready_percent = 100;
    route_cpl_ready_low_seen = 1'b0;
    nhop_cpl_ready_low_seen = 1'b0;
    acl_cpl_ready_low_seen = 1'b0;
    cnt_cpl_ready_low_seen = 1'b0;
    cpl_ready_percent = 0;
    for (int index = 0; index < 40; index++) begin
      send_simple(8'h10, 1);
      send_route(8'h01, 1'b0, 16, 1'b0, index, 0);
      if (ACL_EN) begin
        send_acl_id(8'h40, index, 1);
        send_acl_id(8'h32, 0, 1);
      end
      // In the ACL build a local completion early on would stop the rule and
      // counter engines before their drain queues fill
      if (((index % 4) == 0) && (!ACL_EN || (index >= 36))) begin
        send_simple(8'h33, 1);
      end
    end
    wait_cycles(3000);
    cmd_stalled = (tx_queue.size() != 0) && !cmd_tready;
    if (!cmd_stalled) begin
      fail("command stream not stalled by a full completion queue");
    end
    if (!route_cpl_ready_low_seen || !nhop_cpl_ready_low_seen) begin
      fail("engine cpl_ready never dropped while the completion queue was full");
    end
    if (ACL_EN && (!acl_cpl_ready_low_seen || !cnt_cpl_ready_low_seen)) begin
      fail("ACL engine cpl_ready never dropped while the completion queue was full");
    end
    if (cpl_count != start_count) begin
      fail("completion sent while cpl_tready was low");
    end
    $display("  stalled with %0d beats waiting", tx_queue.size());
    cpl_ready_percent = 30;
    drain_all(50000);
    cpl_ready_percent = 100;
    if (cpl_count - start_count != next_seq - start_seq) begin
      fail($sformatf(
           "%0d completions for %0d commands", cpl_count - start_count, next_seq - start_seq));
    end
    test_end();
  endtask

  task automatic test_irq();
    test_begin("interrupt");
    expect_write(12'h020, 32'h3, 4'hf, RESP_OKAY);
    expect_read(12'h020, 32'h0, RESP_OKAY);
    expect_write(12'h024, 32'h0, 4'hf, RESP_OKAY);

    // Masked events set the status only
    send_simple(8'h99, 0);
    drain_all(1000);
    expect_read(12'h020, 32'h3, RESP_OKAY);
    if (irq !== 1'b0) begin
      fail("irq asserted while masked");
    end

    // Enable the error source
    expect_write(12'h024, 32'h1, 4'hf, RESP_OKAY);
    wait_cycles(3);
    if (irq !== 1'b1) begin
      fail("irq not asserted for a pending enabled error");
    end
    expect_write(12'h020, 32'h1, 4'h0, RESP_OKAY);
    wait_cycles(3);
    if (irq !== 1'b1) begin
      fail("write without strobes cleared the status");
    end
    expect_write(12'h020, 32'h1, 4'h1, RESP_OKAY);
    wait_cycles(3);
    if (irq !== 1'b0) begin
      fail("irq still asserted after clearing the error status");
    end
    expect_read(12'h020, 32'h2, RESP_OKAY);

    // Completion source
    expect_write(12'h024, 32'h2, 4'hf, RESP_OKAY);
    wait_cycles(3);
    if (irq !== 1'b1) begin
      fail("irq not asserted for a queued completion");
    end
    expect_write(12'h020, 32'h2, 4'hf, RESP_OKAY);
    wait_cycles(3);
    if (irq !== 1'b0) begin
      fail("irq still asserted after clearing the completion status");
    end
    send_simple(8'h20, 0);
    drain_all(1000);
    wait_cycles(2);
    if (irq !== 1'b1) begin
      fail("irq not asserted after a barrier completion");
    end
    expect_read(12'h020, 32'h2, RESP_OKAY);
    expect_write(12'h020, 32'h3, 4'hf, RESP_OKAY);
    expect_write(12'h024, 32'h0, 4'hf, RESP_OKAY);
    test_end();
  endtask

  task automatic test_random(input int commands);
    logic [31:0] data;
    logic [ 1:0] resp;
    test_begin($sformatf("random traffic, %0d commands", commands));
    u_route_engine.latency_min = 1;
    u_route_engine.latency_max = 200;
    u_nhop_engine.latency_min = 0;
    u_nhop_engine.latency_max = 40;
    u_route_engine.ready_percent = 50;
    u_nhop_engine.ready_percent = 70;
    u_route_engine.error_percent = 10;
    u_nhop_engine.error_percent = 10;
    u_acl_engine.latency_min = 1;
    u_acl_engine.latency_max = 300;
    u_cnt_engine.latency_min = 1;
    u_cnt_engine.latency_max = 12;
    u_acl_engine.ready_percent = 60;
    u_cnt_engine.ready_percent = 80;
    u_acl_engine.error_percent = 10;
    u_cnt_engine.error_percent = 5;
    stream_valid_percent = 80;
    cpl_ready_percent = 60;
    admit_random = 1'b1;
    for (int index = 0; index < commands; index++) begin
      send_random(15);
      while (tx_queue.size() > 40) begin
        @(negedge clk);
      end
      if ((index % 500) == 499) begin
        $display("  %0d commands queued, %0d completions", index + 1, cpl_count);
      end
    end

    // The busy flag is set while commands are in flight
    axil_read(12'h010, data, resp);
    if (data[4] !== 1'b1) begin
      fail("STATUS busy clear with commands in flight");
    end
    drain_all(200000);
    admit_random = 1'b0;
    u_route_engine.error_percent = 0;
    u_nhop_engine.error_percent = 0;
    u_acl_engine.error_percent = 0;
    u_cnt_engine.error_percent = 0;
    stream_valid_percent = 100;
    cpl_ready_percent = 100;
    wait_cycles(4);
    expect_read(12'h010, 32'h0000_006f, RESP_OKAY);
    expect_read(12'h050, 32'(admitted[0]), RESP_OKAY);
    expect_read(12'h054, 32'(admitted[1]), RESP_OKAY);
    test_end();
  endtask

  task automatic test_counters();
    int total_commands;
    int total_errors;
    test_begin("command and error counters");
    total_commands = 0;
    total_errors   = 0;
    foreach (records[seq]) begin
      total_commands++;
      if (records[seq].completed && (records[seq].dest == DEST_LOCAL) &&
          (records[seq].code != ERR_NONE)) begin
        total_errors++;
      end else if (records[seq].completed && (records[seq].dest != DEST_LOCAL) &&
                   (records[seq].engine_cpl.code != ERR_NONE)) begin
        total_errors++;
      end
    end
    expect_read(12'h058, 32'(total_commands), RESP_OKAY);
    expect_read(12'h018, 32'(total_errors), RESP_OKAY);
    $display("  %0d completions, %0d errors since reset", total_commands, total_errors);
    test_end();
  endtask

  task automatic test_reset_mid_command();
    logic [31:0] data;
    logic [1:0] resp;
    bit ar_first;
    bit aw_first;
    bit read_done;
    bit write_done;
    test_begin("reset in mid-command and access in the first cycle after");

    // Leave a two-beat command half sent and engine work in flight
    u_route_engine.latency_min = 50;
    u_route_engine.latency_max = 100;
    repeat (4) send_route(8'h01, 1'b0, 24, 1'b0, 1, 0);
    send_simple(8'h10, 1);
    wait_cycles(40);
    begin
      logic [CMD_W-1:0] beats[$];
      beats.push_back(route_head(8'h01, 1'b0, 24, 1'b0, 1, 0));
      beats.push_back(random_beat());
      send(beats);
      void'(tx_queue.pop_back());
    end
    wait_cycles(10);
    if (tx_queue.size() != 0) begin
      fail("first beat of the split command was not taken before reset");
    end

    // Reset, then read and write in the first cycle with reset low
    @(negedge clk);
    rst = 1'b1;
    pool_done = 1'b0;
    nhop_done = 1'b0;
    alloc_done = 1'b0;
    acl_done = 1'b0;
    cnt_done = 1'b0;
    repeat (5) @(negedge clk);
    clear_model();
    rst = 1'b0;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = 12'h000;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = 12'h030;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h0bad_cafe;
    s_axil_wstrb = 4'hf;
    @(negedge clk);
    ar_first = ar_taken;
    aw_first = aw_taken && w_taken;
    if (!ar_first || !aw_first) begin
      fail("register port did not accept in the first cycle after reset");
    end
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_axil_bready = 1'b1;
    read_done = 1'b0;
    write_done = 1'b0;
    while (!(read_done && write_done)) begin
      @(negedge clk);
      if (r_taken) begin
        read_done = 1'b1;
        data = r_data_seen;
        resp = r_resp_seen;
        if ((data !== 32'h4752_4642) || (resp !== RESP_OKAY)) begin
          fail($sformatf("first read after reset gave %08h resp %0d", data, resp));
        end
        s_axil_rready = 1'b0;
      end
      if (b_taken) begin
        write_done = 1'b1;
        if (b_resp_seen !== RESP_OKAY) begin
          fail("first write after reset not OKAY");
        end
        s_axil_bready = 1'b0;
      end
    end
    s_axil_rready = 1'b0;
    s_axil_bready = 1'b0;
    expect_read(12'h030, 32'h0bad_cafe, RESP_OKAY);
    expect_read(12'h010, status_value(32'h0), RESP_OKAY);
    expect_read(12'h058, 32'h0, RESP_OKAY);
    if (cmd_tready !== 1'b0) begin
      fail("cmd_tready high before initialization");
    end

    // After initialization the stream starts on a fresh frame
    finish_init();
    u_route_engine.latency_min = 1;
    u_route_engine.latency_max = 10;
    send_route(8'h01, 1'b0, 24, 1'b0, 1, 0);
    send_simple(8'h10, 1);
    send_simple(8'h20, 0);
    drain_all(2000);
    expect_read(12'h018, 32'h0, RESP_OKAY);
    test_end();
  endtask

  // Header cross-check: the C register header packs the same beats
  task automatic test_header();
    logic [127:0] beat;
    logic [127:0] expected;
    test_begin("register header packing");
    for (int trial = 0; trial < 200; trial++) begin
      int kind;
      int field[7];
      kind = $urandom_range(0, 5);
      foreach (field[index]) field[index] = int'($urandom());
      expected = '0;
      expected[23:8] = field[0][15:0];
      case (kind)
        0, 1: begin
          expected[7:0] = (kind == 0) ? 8'h01 : 8'h02;
          expected[41:32] = field[1][9:0];
          expected[42] = field[1][10];
          expected[50:43] = field[2][7:0];
          expected[51] = field[2][8];
          expected[67:52] = field[3][15:0];
          if (kind == 1) begin
            expected[75:68] = field[4][7:0];
          end
        end
        2: begin
          expected[7:0]   = 8'h10;
          expected[47:32] = field[1][15:0];
        end
        3: begin
          expected[7:0]   = 8'h11;
          expected[43:32] = field[1][11:0];
          expected[50:44] = field[2][6:0];
          expected[66:51] = field[3][15:0];
        end
        4: begin
          expected[7:0]   = 8'h12;
          expected[43:32] = field[1][11:0];
          expected[59:44] = field[2][15:0];
        end
        default: begin
          expected[7:0]   = 8'h14;
          expected[43:32] = field[1][11:0];
          expected[59:44] = field[2][15:0];
          expected[75:60] = field[3][15:0];
        end
      endcase
      for (int word = 0; word < 4; word++) begin
        beat[32*word+:32] = 32'(gr_tb_header_beat(kind, field[0], field[1], field[2], field[3],
                                                  field[4], field[5], field[6], 0, word));
      end
      if (beat !== expected) begin
        fail($sformatf("header kind %0d packs %h, expected %h", kind, beat, expected));
      end

      // Check the second beat of route and next-hop commands
      if (kind <= 2) begin
        expected = '0;
        if (kind == 2) begin
          expected[63:0] = {field[3], field[2]};
        end else begin
          expected[63:0] = {field[6], field[5]};
        end
        for (int word = 0; word < 4; word++) begin
          beat[32*word+:32] = 32'(gr_tb_header_beat(kind, field[0], field[1], field[2], field[3],
                                                    field[4], field[5], field[6], 1, word));
        end
        if (beat !== expected) begin
          fail($sformatf("header kind %0d packs beat 1 %h, expected %h", kind, beat, expected));
        end
      end
    end

    // Completion unpack
    for (int trial = 0; trial < 50; trial++) begin
      cpl_t cpl;
      cpl = cpl_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      for (int word = 0; word < 5; word++) begin
        int value;
        value = gr_tb_header_beat(
            6 + word,
            int'(cpl[31:0]),
            int'(cpl[63:32]),
            int'(cpl[95:64]),
            int'(cpl[127:96]),
            0,
            0,
            0,
            0,
            word
        );
        case (word)
          0: if (value != int'({cpl.opcode, cpl.tag})) fail("header tag or opcode");
          1: if (value != int'({cpl.level, cpl.no_change, cpl.code})) fail("header code or level");
          2: if (value != int'(cpl.data[31:0])) fail("header packet count");
          3: if (value != int'(cpl.data[63:32])) fail("header byte count low");
          default: if (value != int'(cpl.data[79:64])) fail("header byte count high");
        endcase
      end
    end

    // ACL commands
    for (int trial = 0; trial < 300; trial++) begin
      int kind;
      int field[24];
      logic [127:0] expected_beats[4];
      int beat_count;
      kind = $urandom_range(0, 5);
      foreach (field[index]) field[index] = int'($urandom());
      foreach (expected_beats[index]) expected_beats[index] = '0;
      expected_beats[0][23:8] = field[0][15:0];
      beat_count = 1;
      case (kind)
        0: begin
          beat_count = 4;
          expected_beats[0][7:0] = 8'h30;
          expected_beats[0][36:32] = field[1][4:0];
          expected_beats[0][55:40] = field[2][15:0];
          expected_beats[0][71:56] = field[3][15:0];
          expected_beats[0][73:72] = field[4][1:0];
          expected_beats[0][74] = field[5][0];
          expected_beats[0][90:75] = field[6][15:0];
          expected_beats[0][93:91] = field[7][2:0];
          expected_beats[0][105:96] = field[8][9:0];
          expected_beats[0][106] = field[9][0];
          expected_beats[1] = {field[13], field[12], field[11], field[10]};
          expected_beats[2] = {field[17], field[16], field[15], field[14]};
          expected_beats[3][15:0] = field[18][15:0];
          expected_beats[3][47:16] = field[19];
          expected_beats[3][79:48] = field[20];
          expected_beats[3][99:80] = field[21][19:0];
        end
        1, 5: begin
          expected_beats[0][7:0] = (kind == 1) ? 8'h31 : 8'h40;
          expected_beats[0][55:40] = field[2][15:0];
        end
        2, 3: expected_beats[0][7:0] = (kind == 2) ? 8'h32 : 8'h33;
        default: begin
          expected_beats[0][7:0] = 8'h34;
          expected_beats[0][36:32] = field[1][4:0];
          expected_beats[0][59:40] = field[2][19:0];
        end
      endcase
      for (int beat_index = 0; beat_index < beat_count; beat_index++) begin
        for (int word = 0; word < 4; word++) begin
          beat[32*word+:32] = 32'(gr_tb_header_acl(kind, field, beat_index, word));
        end
        if (beat !== expected_beats[beat_index]) begin
          fail($sformatf("header ACL kind %0d packs beat %0d %h, expected %h", kind, beat_index,
                         beat, expected_beats[beat_index]));
        end
      end
    end
    test_end();
  endtask

  // Sequence
  initial begin
    $display("gr_cmd unit test, ACL_EN=%0d, DRAIN_CYCLES=%0d", ACL_EN, DRAIN_CYCLES);
    apply_reset(8);
    test_reset_values();
    test_registers();
    test_header();
    test_decode();
    test_local_errors();
    test_acl_decode();
    test_drain();
    test_barrier();
    test_irq();
    test_cpl_full();
    test_random(3000);
    test_counters();
    test_reset_mid_command();
    test_random(1000);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    gr_tb_exit((tests_failed == 0) ? 0 : 1);
  end

endmodule
