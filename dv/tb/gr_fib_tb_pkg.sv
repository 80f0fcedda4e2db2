// Testbench constants and formats

package gr_fib_tb_pkg;

  // Port widths
  localparam int unsigned KEY_BITS = 400;
  localparam int unsigned RESULT_BITS = 128;
  localparam int unsigned BEAT_BITS = 128;

  // Table sizes
  localparam int unsigned VRF_COUNT = 1024;
  localparam int unsigned NEXT_HOP_COUNT = 65536;
  localparam int unsigned GROUP_COUNT = 4096;
  localparam int unsigned BUCKET_COUNT = 128;

  // Timing
`ifdef GR_TB_LATENCY
  localparam int unsigned LOOKUP_LATENCY = `GR_TB_LATENCY;
`else
  localparam int unsigned LOOKUP_LATENCY = 86;
`endif
  localparam int unsigned RESULT_QUEUE_DEPTH = 128;
  localparam int unsigned KEY_WINDOW = 130;
  localparam int unsigned COMPLETION_QUEUE_DEPTH = 16;

  // Families
  localparam bit FAMILY_IPV4 = 1'b0;
  localparam bit FAMILY_IPV6 = 1'b1;

  // Opcodes
  localparam logic [7:0] OP_ROUTE_ADD = 8'h01;
  localparam logic [7:0] OP_ROUTE_DELETE = 8'h02;
  localparam logic [7:0] OP_NEXT_HOP_WRITE = 8'h10;
  localparam logic [7:0] OP_BUCKET_WRITE = 8'h11;
  localparam logic [7:0] OP_MEMBER_ADD = 8'h12;
  localparam logic [7:0] OP_MEMBER_REMOVE = 8'h13;
  localparam logic [7:0] OP_MEMBER_REPLACE = 8'h14;
  localparam logic [7:0] OP_BARRIER = 8'h20;
  localparam logic [7:0] OP_ACL_INSERT = 8'h30;
  localparam logic [7:0] OP_ACL_DELETE = 8'h31;
  localparam logic [7:0] OP_ACL_COMMIT = 8'h32;
  localparam logic [7:0] OP_ACL_DISCARD = 8'h33;
  localparam logic [7:0] OP_ACL_TUPLE = 8'h34;
  localparam logic [7:0] OP_COUNTER_READ = 8'h40;

  // Error codes
  localparam logic [7:0] CODE_NONE = 8'd0;
  localparam logic [7:0] CODE_BAD_OPCODE = 8'd1;
  localparam logic [7:0] CODE_BAD_FRAME = 8'd2;
  localparam logic [7:0] CODE_BAD_FIELD = 8'd3;
  localparam logic [7:0] CODE_TOO_LARGE = 8'd4;
  localparam logic [7:0] CODE_POOL_FULL = 8'd5;
  localparam logic [7:0] CODE_UNSUPPORTED = 8'd6;
  localparam logic [7:0] CODE_NOT_FOUND = 8'd7;
  localparam logic [7:0] CODE_TABLE_FULL = 8'd8;
  localparam logic [7:0] CODE_STAGE_FULL = 8'd9;
  localparam logic [7:0] CODE_NOT_MEMBER = 8'd10;
  localparam logic [7:0] CODE_GROUP_FULL = 8'd11;
  localparam logic [7:0] CODE_MEMBER_EXISTS = 8'd12;
  localparam logic [7:0] CODE_RULE_EXISTS = 8'd13;
  localparam logic [7:0] CODE_TABLE_BUSY = 8'd14;

  // Register addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_SIZES = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_ERR_LOG = 12'h014;
  localparam logic [11:0] REG_ERR_COUNT = 12'h018;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_HASH_SEED = 12'h030;
  localparam logic [11:0] REG_HASH_ROTATE = 12'h034;
  localparam logic [11:0] REG_EPOCH = 12'h040;
  localparam logic [11:0] REG_EPOCH_INFLIGHT0 = 12'h044;
  localparam logic [11:0] REG_EPOCH_INFLIGHT1 = 12'h048;
  localparam logic [11:0] REG_LOOKUPS0 = 12'h050;
  localparam logic [11:0] REG_LOOKUPS1 = 12'h054;
  localparam logic [11:0] REG_COMMANDS = 12'h058;
  localparam logic [11:0] REG_ACL_STATE = 12'h060;
  localparam logic [11:0] REG_NODE_USED = 12'h100;
  localparam logic [11:0] REG_ACL_TUPLE = 12'h200;

  // Register values
  localparam logic [31:0] ID_VALUE = 32'h4752_4642;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_ROUTE_VALUE = {8'd4, 8'd8, 8'd16, 8'd0};
  localparam logic [31:0] BUILD_ACL_VALUE = {8'd4, 8'd8, 8'd16, 8'd1};
  localparam logic [31:0] STATUS_READY_VALUE = 32'h0000_006F;
  localparam logic [31:0] SIZES_VALUE = {8'd7, 8'd10, 8'd12, 8'd16};

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Flow hash polynomial
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;

  // Result status
  localparam logic [1:0] STATUS_MISS = 2'd0;
  localparam logic [1:0] STATUS_HIT = 2'd1;
  localparam logic [1:0] STATUS_DENY = 2'd2;

  // ACL sizes
  localparam int unsigned ACL_TABLES = 32;
  localparam int unsigned ACL_RULE_IDS = 32768;
  localparam int unsigned ACL_STAGE_LIMIT = 64;
  localparam int unsigned ACL_TABLE_SLOTS = 1168;
  localparam int unsigned ACL_BUCKET_SLOTS = 8;
  localparam int unsigned ACL_STASH = 16;

  // ACL actions
  localparam logic [1:0] ACTION_PERMIT = 2'd0;
  localparam logic [1:0] ACTION_DENY = 2'd1;
  localparam logic [1:0] ACTION_REDIRECT = 2'd2;
  localparam logic [1:0] ACTION_REMARK = 2'd3;

  typedef logic [KEY_BITS-1:0] key_data_t;
  typedef logic [RESULT_BITS-1:0] result_data_t;
  typedef logic [BEAT_BITS-1:0] beat_t;

  typedef struct packed {
    logic [15:0]  packet_length;
    logic [2:0]   priority_code;
    logic [5:0]   dscp;
    logic [7:0]   protocol;
    logic [15:0]  destination_port;
    logic [15:0]  source_port;
    logic         family;
    logic [9:0]   vrf;
    logic [127:0] source;
    logic [127:0] destination;
  } key_fields_t;

  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  reserved;
    logic [11:0] group;
    logic [15:0] rule;
    logic [15:0] next_hop;
    logic [7:0]  length;
    logic        default_route;
    logic [2:0]  traffic_class;
    logic        acl_hit;
    logic        ecmp;
    logic [1:0]  status;
  } result_fields_t;

  typedef struct packed {
    logic [79:0] data;
    logic [10:0] reserved;
    logic [3:0]  level;
    logic        no_change;
    logic [7:0]  code;
    logic [7:0]  opcode;
    logic [15:0] tag;
  } completion_fields_t;

  // Route target: ECMP flag and next-hop or group index
  typedef struct packed {
    logic        ecmp;
    logic [15:0] index;
  } target_t;

  // ACL rule as the insert command carries it
  typedef struct {
    logic [4:0]   table_index;
    logic [15:0]  id;
    logic [15:0]  rank;
    logic [1:0]   action;
    target_t      target;
    logic [2:0]   traffic_class;
    logic [9:0]   vrf;
    logic         family;
    logic [127:0] source;
    logic [127:0] destination;
    logic [7:0]   source_length;
    logic [7:0]   destination_length;
    logic [15:0]  source_port_low;
    logic [15:0]  source_port_high;
    logic [15:0]  destination_port_low;
    logic [15:0]  destination_port_high;
    logic [7:0]   protocol;
    logic         protocol_any;
    logic [5:0]   dscp;
    logic         dscp_any;
    logic [2:0]   priority_code;
    logic         priority_any;
  } acl_rule_t;

  // Tuple in the ACL_TUPLE layout
  typedef struct packed {
    logic       destination_port_exact;
    logic       source_port_exact;
    logic       protocol_exact;
    logic       family;
    logic [7:0] destination_length;
    logic [7:0] source_length;
  } acl_tuple_t;

  // Pack a key
  function automatic key_data_t make_key(
      input logic [9:0] vrf, input logic family, input logic [127:0] destination,
      input logic [127:0] source, input logic [15:0] source_port,
      input logic [15:0] destination_port, input logic [7:0] protocol,
      input logic [2:0] priority_code);
    key_fields_t fields;
    fields                  = '0;
    fields.vrf              = vrf;
    fields.family           = family;
    fields.destination      = destination;
    fields.source           = source;
    fields.source_port      = source_port;
    fields.destination_port = destination_port;
    fields.protocol         = protocol;
    fields.priority_code    = priority_code;
    return key_data_t'({68'd0, fields});
  endfunction

  function automatic key_fields_t key_fields(input key_data_t key);
    return key[331:0];
  endfunction

  // Flow hash over the key tuple
  function automatic logic [31:0] flow_crc(input key_data_t key, input logic [31:0] seed);
    key_fields_t fields;
    logic [319:0] vector;
    logic [31:0] crc;
    logic feedback;
    fields = key_fields(key);
    vector = {
      6'd0,
      fields.vrf,
      7'd0,
      fields.family,
      fields.destination,
      fields.source,
      fields.source_port,
      fields.destination_port,
      fields.protocol
    };
    crc = seed;
    for (int i = 319; i >= 0; i--) begin
      feedback = vector[i] ^ crc[31];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [6:0] flow_bucket(input key_data_t key, input logic [31:0] seed,
                                             input logic [4:0] rotate);
    logic [31:0] crc;
    logic [63:0] doubled;
    crc = flow_crc(key, seed);
    doubled = {crc, crc} >> rotate;
    return doubled[6:0];
  endfunction

  function automatic int unsigned max_length(input logic family);
    return (family == FAMILY_IPV6) ? 128 : 32;
  endfunction

  // Clear address bits beyond the prefix length
  function automatic logic [127:0] mask_prefix(input logic [127:0] address, input logic family,
                                               input int unsigned length);
    logic [127:0] mask;
    if (length == 0) return '0;
    if (family == FAMILY_IPV4) begin
      if (length > 32) length = 32;
      mask = {96'd0, 32'hFFFF_FFFF << (32 - length)};
    end else begin
      if (length > 128) length = 128;
      mask = {128{1'b1}} << (128 - length);
    end
    return address & mask;
  endfunction

  // Command beat builders
  function automatic beat_t beat_head(input logic [7:0] opcode, input logic [15:0] tag);
    beat_t beat;
    beat = '0;
    beat[7:0] = opcode;
    beat[23:8] = tag;
    return beat;
  endfunction

  function automatic beat_t beat_route(
      input logic [7:0] opcode, input logic [15:0] tag, input logic [9:0] vrf, input logic family,
      input logic [7:0] length, input target_t target, input logic [7:0] cover_length);
    beat_t beat;
    beat = beat_head(opcode, tag);
    beat[41:32] = vrf;
    beat[42] = family;
    beat[50:43] = length;
    beat[51] = target.ecmp;
    beat[67:52] = target.index;
    if (opcode == OP_ROUTE_DELETE) beat[75:68] = cover_length;
    return beat;
  endfunction

  // Rule that matches every key of one VRF and family
  function automatic acl_rule_t acl_rule_any(input logic [4:0] table_index, input logic [15:0] id,
                                             input logic [9:0] vrf, input logic family);
    acl_rule_t rule;
    rule.table_index = table_index;
    rule.id = id;
    rule.rank = 0;
    rule.action = ACTION_PERMIT;
    rule.target = '0;
    rule.traffic_class = 0;
    rule.vrf = vrf;
    rule.family = family;
    rule.source = '0;
    rule.destination = '0;
    rule.source_length = 0;
    rule.destination_length = 0;
    rule.source_port_low = 0;
    rule.source_port_high = 16'hFFFF;
    rule.destination_port_low = 0;
    rule.destination_port_high = 16'hFFFF;
    rule.protocol = 0;
    rule.protocol_any = 1;
    rule.dscp = 0;
    rule.dscp_any = 1;
    rule.priority_code = 0;
    rule.priority_any = 1;
    return rule;
  endfunction

  // Beats of an ACL rule insert
  function automatic void acl_insert_beats(input logic [15:0] tag, input acl_rule_t rule,
                                           output beat_t beats[4]);
    beats[0] = beat_head(OP_ACL_INSERT, tag);
    beats[0][36:32] = rule.table_index;
    beats[0][55:40] = rule.id;
    beats[0][71:56] = rule.rank;
    beats[0][73:72] = rule.action;
    beats[0][74] = rule.target.ecmp;
    beats[0][90:75] = rule.target.index;
    beats[0][93:91] = rule.traffic_class;
    beats[0][105:96] = rule.vrf;
    beats[0][106] = rule.family;
    beats[1] = rule.source;
    beats[2] = rule.destination;
    beats[3] = '0;
    beats[3][7:0] = rule.source_length;
    beats[3][15:8] = rule.destination_length;
    beats[3][31:16] = rule.source_port_low;
    beats[3][47:32] = rule.source_port_high;
    beats[3][63:48] = rule.destination_port_low;
    beats[3][79:64] = rule.destination_port_high;
    beats[3][87:80] = rule.protocol;
    beats[3][88] = rule.protocol_any;
    beats[3][94:89] = rule.dscp;
    beats[3][95] = rule.dscp_any;
    beats[3][98:96] = rule.priority_code;
    beats[3][99] = rule.priority_any;
  endfunction

  // Decode an ACL rule insert
  function automatic acl_rule_t acl_rule_of(input beat_t beats[$]);
    acl_rule_t rule;
    rule.table_index = beats[0][36:32];
    rule.id = beats[0][55:40];
    rule.rank = beats[0][71:56];
    rule.action = beats[0][73:72];
    rule.target.ecmp = beats[0][74];
    rule.target.index = beats[0][90:75];
    rule.traffic_class = beats[0][93:91];
    rule.vrf = beats[0][105:96];
    rule.family = beats[0][106];
    rule.source = beats[1];
    rule.destination = beats[2];
    rule.source_length = beats[3][7:0];
    rule.destination_length = beats[3][15:8];
    rule.source_port_low = beats[3][31:16];
    rule.source_port_high = beats[3][47:32];
    rule.destination_port_low = beats[3][63:48];
    rule.destination_port_high = beats[3][79:64];
    rule.protocol = beats[3][87:80];
    rule.protocol_any = beats[3][88];
    rule.dscp = beats[3][94:89];
    rule.dscp_any = beats[3][95];
    rule.priority_code = beats[3][98:96];
    rule.priority_any = beats[3][99];
    return rule;
  endfunction

  // Prefix compare of an ACL rule, IPv4 on bits 31:0 only
  function automatic bit acl_prefix_match(input logic [127:0] address, input logic [127:0] prefix,
                                          input logic family, input logic [7:0] length);
    if (family == FAMILY_IPV4) begin
      address[127:32] = '0;
      prefix[127:32]  = '0;
    end
    return mask_prefix(address, family, 32'(length)) == mask_prefix(prefix, family, 32'(length));
  endfunction

  function automatic bit acl_rule_matches(input acl_rule_t rule, input key_data_t key);
    key_fields_t fields;
    fields = key_fields(key);
    if (fields.vrf != rule.vrf || fields.family != rule.family) return 0;
    if (!acl_prefix_match(fields.source, rule.source, rule.family, rule.source_length)) return 0;
    if (!acl_prefix_match(fields.destination, rule.destination, rule.family,
                          rule.destination_length))
      return 0;
    if (fields.source_port < rule.source_port_low || fields.source_port > rule.source_port_high)
      return 0;
    if (fields.destination_port < rule.destination_port_low ||
        fields.destination_port > rule.destination_port_high)
      return 0;
    if (!rule.protocol_any && fields.protocol != rule.protocol) return 0;
    if (!rule.dscp_any && fields.dscp != rule.dscp) return 0;
    if (!rule.priority_any && fields.priority_code != rule.priority_code) return 0;
    return 1;
  endfunction

  // Pack a key with every field
  function automatic key_data_t make_full_key(
      input logic [9:0] vrf, input logic family, input logic [127:0] destination,
      input logic [127:0] source, input logic [15:0] source_port,
      input logic [15:0] destination_port, input logic [7:0] protocol, input logic [5:0] dscp,
      input logic [2:0] priority_code, input logic [15:0] packet_length);
    key_fields_t fields;
    fields                  = '0;
    fields.vrf              = vrf;
    fields.family           = family;
    fields.destination      = destination;
    fields.source           = source;
    fields.source_port      = source_port;
    fields.destination_port = destination_port;
    fields.protocol         = protocol;
    fields.dscp             = dscp;
    fields.priority_code    = priority_code;
    fields.packet_length    = packet_length;
    return key_data_t'({68'd0, fields});
  endfunction

  function automatic string target_text(input target_t target);
    return $sformatf("%s %0d", target.ecmp ? "group" : "hop", target.index);
  endfunction

  function automatic string result_text(input result_data_t data);
    result_fields_t fields;
    fields = data;
    return $sformatf(
        "st=%0d ecmp=%0d acl=%0d tc=%0d def=%0d len=%0d nh=%0d rule=%0d grp=%0d rsv=%0d data=%h",
        fields.status,
        fields.ecmp,
        fields.acl_hit,
        fields.traffic_class,
        fields.default_route,
        fields.length,
        fields.next_hop,
        fields.rule,
        fields.group,
        fields.reserved,
        fields.data
    );
  endfunction

  function automatic string key_text(input key_data_t key);
    key_fields_t fields;
    fields = key_fields(key);
    if (fields.family == FAMILY_IPV4)
      return $sformatf(
          "vrf %0d v4 %0d.%0d.%0d.%0d",
          fields.vrf,
          fields.destination[31:24],
          fields.destination[23:16],
          fields.destination[15:8],
          fields.destination[7:0]
      );
    return $sformatf("vrf %0d v6 %h", fields.vrf, fields.destination);
  endfunction

  function automatic string prefix_text(input logic [9:0] vrf, input logic family,
                                        input logic [127:0] prefix, input int unsigned length);
    if (family == FAMILY_IPV4)
      return $sformatf(
          "vrf %0d %0d.%0d.%0d.%0d/%0d",
          vrf,
          prefix[31:24],
          prefix[23:16],
          prefix[15:8],
          prefix[7:0],
          length
      );
    return $sformatf("vrf %0d %h/%0d", vrf, prefix, length);
  endfunction

endpackage
