// ACL classifier definitions

package gr_acl_pkg;
  import gr_pkg::*;

  // Key fields that a rule is compared against
  typedef struct packed {
    logic [VRF_W-1:0]      vrf;
    logic                  family;
    logic [ADDR_W-1:0]     src;
    logic [ADDR_W-1:0]     dst;
    logic [KEY_PORT_W-1:0] src_port;
    logic [KEY_PORT_W-1:0] dst_port;
    logic [7:0]            protocol;
    logic [5:0]            dscp;
    logic [2:0]            prio;
  } acl_match_key_t;

  // Rule competing for the winner
  typedef struct packed {
    logic                   valid;
    logic [RULE_PRIO_W-1:0] rank;
    logic [RULE_ID_W-1:0]   id;
    acl_action_e            action;
    target_t                target;
    logic [2:0]             tclass;
  } acl_cand_t;

  // First compare stage of one slot
  // The candidate's valid bit holds the visibility and the short field
  // compares, the wide compares are kept apart until the second stage.
  typedef struct packed {
    logic      src_ok;
    logic      dst_ok;
    logic      sport_ok;
    logic      dport_ok;
    acl_cand_t cand;
  } acl_check_t;

  // Pipeline shape
  // Every table hands the lane tree the survivors of one pick level over its
  // bucket slots and of three over its stash. The tree picks two levels per
  // cycle.
  localparam int unsigned ACL_STASH_KEEP = (ACL_STASH + 7) / 8;
  localparam int unsigned ACL_TABLE_CANDS = ACL_SLOTS + ACL_STASH_KEEP;
  localparam int unsigned ACL_LANE_CANDS = ACL_TABLES * ACL_TABLE_CANDS;
  localparam int unsigned ACL_TREE_STAGES = ($clog2(ACL_LANE_CANDS) + 1) / 2;

  // Bucket read timing, in cycles after the key
  // The bucket index is formed from the hash's CRC register three cycles
  // after the key, and the tables' group registers take it from there. A
  // read reaches the array with the writes of its cycle when its latency is
  // at least the write latency, and RD_LAT - 1 cycles after the index when
  // it is lower. The stash and the committed generation are sampled in that
  // cycle too.
  localparam int unsigned ACL_ADDR_CYCLES = 3;
  localparam int unsigned ACL_SAMPLE_CYCLES =
      ACL_ADDR_CYCLES + ((ACL_RD_LAT < ACL_WR_LAT) ? ACL_RD_LAT : ACL_WR_LAT) - 1;
  localparam int unsigned ACL_DATA_CYCLES = ACL_ADDR_CYCLES + ACL_RD_LAT;
  localparam int unsigned ACL_TREE_CYCLES = ACL_DATA_CYCLES + 2;
  localparam int unsigned ACL_WIN_CYCLES = ACL_TREE_CYCLES + ACL_TREE_STAGES;
  localparam int unsigned ACL_RES_CYCLES = WALK_CYCLES;

  // Compare one slot against a key, first stage
  function automatic acl_check_t acl_compare(input acl_slot_t slot, input logic committed_gen,
                                             input acl_match_key_t key);
    acl_rule_t  rule;
    acl_check_t check;
    rule = slot.rule;
    check.cand.valid = acl_slot_visible(slot, committed_gen) && (rule.vrf == key.vrf) &&
        (rule.family == key.family) && (rule.protocol_any || (rule.protocol == key.protocol)) &&
        (rule.dscp_any || (rule.dscp == key.dscp)) && (rule.prio_any || (rule.prio == key.prio));
    check.src_ok = (key.src & prefix_mask(rule.family, rule.src_len)) == rule.src;
    check.dst_ok = (key.dst & prefix_mask(rule.family, rule.dst_len)) == rule.dst;
    check.sport_ok = (rule.sport_lo <= key.src_port) && (key.src_port <= rule.sport_hi);
    check.dport_ok = (rule.dport_lo <= key.dst_port) && (key.dst_port <= rule.dport_hi);
    check.cand.rank = rule.rank;
    check.cand.id = rule.id;
    check.cand.action = rule.action;
    check.cand.target = rule.target;
    check.cand.tclass = rule.tclass;
    return check;
  endfunction

  // Combine the first stage into a candidate, second stage
  function automatic acl_cand_t acl_resolve(input acl_check_t check);
    acl_cand_t cand;
    cand = check.cand;
    cand.valid = check.cand.valid && check.src_ok && check.dst_ok && check.sport_ok &&
        check.dport_ok;
    return cand;
  endfunction

  // Higher rank wins, then the lower rule identifier
  function automatic acl_cand_t acl_pick(input acl_cand_t first, input acl_cand_t second);
    logic first_wins;
    first_wins = first.valid && (!second.valid || (first.rank > second.rank) ||
        ((first.rank == second.rank) && (first.id < second.id)));
    return first_wins ? first : second;
  endfunction

endpackage
