// Rule engine testbench helpers

package gr_aclupd_tb_pkg;
  import gr_pkg::*;

  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;
  localparam int unsigned WAYS = 2;
  localparam int unsigned TABLE_SLOTS = WAYS * ACL_BUCKETS * ACL_SLOTS + ACL_STASH;
  localparam int unsigned BUCKET_LOCATIONS = ACL_TABLES * WAYS * ACL_BUCKETS * ACL_SLOTS;
  localparam int unsigned LOCATIONS = BUCKET_LOCATIONS + ACL_TABLES * ACL_STASH;
  localparam int unsigned GROUP_LIMIT = 4096;

  // Model state of one rule identifier
  typedef enum int {
    RULE_ABSENT,
    RULE_LIVE,
    RULE_STAGED_INSERT,
    RULE_STAGED_DELETE
  } rule_state_e;

  typedef struct {
    rule_state_e state;
    int unsigned table_index;
    acl_rule_t   rule;
  } rule_entry_t;

  // Allowed completions of one command
  typedef struct {
    logic [15:0] codes;
    logic        no_change;
  } outcome_t;

  // Random source
  // The testbench keeps its own generator so that a seed gives the same
  // stimulus whatever the simulator does with $urandom.
  class gr_aclupd_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : int'(next() % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function logic [127:0] wide();
      return {next(), next()};
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // CRC-32 over the hash vector, most significant bit first
  function automatic logic [31:0] acl_crc(input logic [ACL_HASH_W-1:0] data);
    logic [31:0] crc;
    logic feedback;
    crc = ACL_HASH_SEED;
    for (int bit_index = ACL_HASH_W - 1; bit_index >= 0; bit_index--) begin
      feedback = data[bit_index] ^ crc[31];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [31:0] rule_hash(input acl_tuple_t tuple, input acl_rule_t rule);
    return acl_crc(acl_hash_input(tuple, rule.vrf, rule.src, rule.dst, rule.protocol,
                                  rule.sport_lo, rule.dport_lo));
  endfunction

  function automatic int unsigned rule_bucket(input acl_tuple_t tuple, input acl_rule_t rule,
                                              input int unsigned way);
    return int'(acl_bucket(rule_hash(tuple, rule), way[0]));
  endfunction

  function automatic int unsigned max_length(input logic family);
    return (family == FAMILY_V6) ? ADDR_W : V4_ADDR_W;
  endfunction

  // Prefix bits beyond the lengths are dropped when a rule is stored
  function automatic acl_rule_t stored_rule(input acl_rule_t rule);
    acl_rule_t stored;
    stored = rule;
    stored.src = rule.src & prefix_mask(rule.family, rule.src_len);
    stored.dst = rule.dst & prefix_mask(rule.family, rule.dst_len);
    return stored;
  endfunction

  function automatic bit rule_fields_bad(input acl_rule_t rule);
    return (rule.src_len > max_length(rule.family)) || (rule.dst_len > max_length(rule.family))
        || (rule.sport_lo > rule.sport_hi) || (rule.dport_lo > rule.dport_hi)
        || ((rule.action == ACT_REDIRECT) && rule.target.ecmp
            && (int'(rule.target.index) >= GROUP_LIMIT));
  endfunction

  function automatic bit rule_fits(input acl_tuple_t tuple, input acl_rule_t rule);
    return (rule.family == tuple.family) && (rule.src_len >= tuple.src_len)
        && (rule.dst_len >= tuple.dst_len)
        && !(tuple.protocol_exact && rule.protocol_any)
        && !(tuple.sport_exact && (rule.sport_lo != rule.sport_hi))
        && !(tuple.dport_exact && (rule.dport_lo != rule.dport_hi));
  endfunction

  function automatic bit tuple_fields_bad(input acl_tuple_t tuple);
    return (tuple.src_len > max_length(tuple.family)) || (tuple.dst_len > max_length(tuple.family));
  endfunction

  // Location numbering of bucket slots and stash entries
  function automatic int unsigned bucket_location(int unsigned table_index, int unsigned way,
                                                  int unsigned bucket, int unsigned slot);
    return ((table_index * WAYS + way) * ACL_BUCKETS + bucket) * ACL_SLOTS + slot;
  endfunction

  function automatic int unsigned stash_location(int unsigned table_index, int unsigned entry);
    return BUCKET_LOCATIONS + table_index * ACL_STASH + entry;
  endfunction

  function automatic bit is_stash(int unsigned location);
    return location >= BUCKET_LOCATIONS;
  endfunction

  function automatic int unsigned location_table(int unsigned location);
    return is_stash(location) ? (location - BUCKET_LOCATIONS) / ACL_STASH
        : location / (WAYS * ACL_BUCKETS * ACL_SLOTS);
  endfunction

  function automatic int unsigned location_way(int unsigned location);
    return (location / (ACL_BUCKETS * ACL_SLOTS)) % WAYS;
  endfunction

  function automatic int unsigned location_bucket(int unsigned location);
    return (location / ACL_SLOTS) % ACL_BUCKETS;
  endfunction

  function automatic string location_name(int unsigned location);
    if (is_stash(location)) begin
      return $sformatf("table %0d stash %0d", location_table(location),
                       (location - BUCKET_LOCATIONS) % ACL_STASH);
    end
    return $sformatf("table %0d way %0d bucket %0d slot %0d", location_table(location),
                     location_way(location), location_bucket(location), location % ACL_SLOTS);
  endfunction

  function automatic string state_name(input slot_state_e state);
    unique case (state)
      SLOT_FREE: return "free";
      SLOT_LIVE: return "live";
      SLOT_INS: return "staged insert";
      default: return "staged delete";
    endcase
  endfunction

  function automatic string code_name(input error_e code);
    return code.name();
  endfunction

  function automatic string codes_text(input logic [15:0] codes);
    string text;
    text = "";
    for (int code = 0; code < 16; code++) begin
      if (codes[code]) begin
        text = {text, (text == "") ? "" : " or ", code_name(error_e'(code))};
      end
    end
    return text;
  endfunction

  function automatic logic [15:0] code_bit(input error_e code);
    return 16'(1) << code;
  endfunction

endpackage
