// Grenoble-FIB shared definitions

package gr_pkg;

  import gr_ram_pkg::*;

  // Configuration
  // GR_FORMAL_CFG selects the small parameter set used by the proofs.
`ifdef GR_FORMAL_CFG
  localparam int unsigned STRIDE = 2;
  localparam int unsigned ADDR_W = 4;
  localparam int unsigned V4_ADDR_W = 2;
  localparam int unsigned LEVELS = 2;
  localparam int unsigned V4_LEVELS = 1;
  localparam int unsigned VRF_W = 1;
  localparam int unsigned LEN_W = 3;
  localparam int unsigned NH_W = 2;
  localparam int unsigned NH_DATA_W = 4;
  localparam int unsigned GROUP_W = 1;
  localparam int unsigned BUCKET_W = 2;
  localparam int unsigned NODE_AW = 2;
  localparam int unsigned RUN_AW = 5;
  localparam int unsigned SPARSE_RUNS = 2;
  localparam int unsigned RUN_BANKS = 2;
  localparam int unsigned KEY_PORT_W = 2;
  localparam int unsigned KEY_RSVD_W = 1;
  localparam int unsigned RES_RSVD_W = 1;
  localparam int unsigned NODE_DEPTH[LEVELS] = '{4, 4};
  localparam int unsigned RUN_DEPTH[LEVELS] = '{32, 32};
  localparam int unsigned ACL_TABLES = 2;
  localparam int unsigned ACL_BUCKETS = 2;
  localparam int unsigned ACL_SLOTS = 2;
  localparam int unsigned ACL_STASH = 2;
  localparam int unsigned ACL_MAX_MOVES = 4;
  localparam int unsigned ACL_STAGE_DEPTH = 4;
  localparam int unsigned RULE_ID_W = 3;
  localparam int unsigned RULE_PRIO_W = 2;
`else
  localparam int unsigned STRIDE = 8;
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned V4_ADDR_W = 32;
  localparam int unsigned LEVELS = 16;
  localparam int unsigned V4_LEVELS = 4;
  localparam int unsigned VRF_W = 10;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned NH_W = 16;
  localparam int unsigned NH_DATA_W = 64;
  localparam int unsigned GROUP_W = 12;
  localparam int unsigned BUCKET_W = 7;
  localparam int unsigned NODE_AW = 18;
  localparam int unsigned RUN_AW = 21;
  localparam int unsigned SPARSE_RUNS = 8;
  localparam int unsigned RUN_BANKS = 8;
  localparam int unsigned KEY_PORT_W = 16;
  localparam int unsigned KEY_RSVD_W = 68;
  localparam int unsigned RES_RSVD_W = 4;
  // Pool depths per level
  // Level 0 has no node pool: its nodes are the root entries. The full-size
  // depths come from the encoding model of the generated full-size table
  // (make encoding). Each level gets a quarter more nodes and run words than
  // that table uses, rounded up to 4,096 nodes and to whole buddy chunk
  // words, and level 2 is then cut to what keeps the run pools within
  // 56 Mbit per copy (2,258,483 words). Run depths are whole multiples of
  // 64 blocks of 256 words, or below 16,384 words.
  // GR_SMALL_POOLS selects pools that a testbench can fill with a few
  // hundred routes. GR_TREE_POOLS selects pools small enough to simulate on
  // the tile models, with the level-1 node pool and the level-2 run pool
  // deep enough to be trees of several tile groups. The level-1 node pool
  // holds 8,320 nodes so that its control copy has five tile rows, one more
  // than a group of eight tile columns holds. Neither is set in the shipped
  // build.
`ifdef GR_SMALL_POOLS
  localparam int unsigned NODE_DEPTH[LEVELS] = '{
      2048, 64, 32, 256, 256, 256, 256, 256,
      256, 256, 256, 256, 256, 256, 256, 256
  };
  localparam int unsigned RUN_DEPTH[LEVELS] = '{
      32768, 1024, 1024, 2048, 2048, 2048, 2048, 2048,
      2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048
  };
`elsif GR_TREE_POOLS
  localparam int unsigned NODE_DEPTH[LEVELS] = '{
      2048, 8320, 768, 768, 512, 512, 256, 256,
      256, 256, 256, 256, 256, 256, 256, 256
  };
  localparam int unsigned RUN_DEPTH[LEVELS] = '{
      32768, 4096, 98304, 2048, 4096, 4096, 2048, 2048,
      2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048
  };
`else
  localparam int unsigned NODE_DEPTH[LEVELS] = '{
      2048, 12288, 69632, 135168, 36864, 86016, 32768, 20480,
      8192, 8192, 8192, 8192, 8192, 8192, 8192, 8192
  };
  localparam int unsigned RUN_DEPTH[LEVELS] = '{
      32768, 147456, 1687552, 9984, 163840, 163840, 4096, 4096,
      4096, 4096, 4096, 4096, 4096, 4096, 4096, 4096
  };
`endif
  // ACL geometry
  localparam int unsigned ACL_TABLES = 32;
  localparam int unsigned ACL_BUCKETS = 144;
  localparam int unsigned ACL_SLOTS = 4;
  localparam int unsigned ACL_STASH = 16;
  localparam int unsigned ACL_MAX_MOVES = 64;
  localparam int unsigned ACL_STAGE_DEPTH = 64;
  localparam int unsigned RULE_ID_W = 15;
  localparam int unsigned RULE_PRIO_W = 16;
`endif

  // Derived sizes
  localparam int unsigned LANES = 2;
  localparam int unsigned FANOUT = 1 << STRIDE;
  localparam int unsigned LEVEL_W = $clog2(LEVELS);
  localparam int unsigned ROOTS = 2 << VRF_W;
  localparam int unsigned ROOT_AW = VRF_W + 1;
  localparam int unsigned GROUPS = 1 << GROUP_W;
  localparam int unsigned BUCKETS = 1 << BUCKET_W;
  localparam int unsigned BUCKET_AW = GROUP_W + BUCKET_W;
  localparam int unsigned NEXT_HOPS = 1 << NH_W;
  localparam int unsigned RUN_BANK_W = $clog2(RUN_BANKS);
  localparam int unsigned RUN_ROW_AW = RUN_AW - RUN_BANK_W;
  localparam int unsigned SPARSE_CNT_W = $clog2(SPARSE_RUNS);
  localparam int unsigned MAX_ORDER = STRIDE;
  localparam int unsigned ORDER_W = $clog2(MAX_ORDER + 1);
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned EPOCHS = 1 << EPOCH_W;
  localparam int unsigned ACL_TABLE_W = $clog2(ACL_TABLES);
  localparam int unsigned ACL_BUCKET_AW = $clog2(ACL_BUCKETS);
  localparam int unsigned ACL_SLOT_W = $clog2(ACL_SLOTS);
  localparam int unsigned ACL_STASH_W = $clog2(ACL_STASH);
  localparam int unsigned ACL_RULES = 1 << RULE_ID_W;
  localparam int unsigned ACL_FOLD_W = (ADDR_W > 32) ? 32 : ADDR_W;
  localparam int unsigned CNT_PKT_W = 32;
  localparam int unsigned CNT_BYTE_W = 48;

  // Pipeline timing
  // The level stage lengths and the latency follow the pool latencies below.
  localparam int unsigned INTAKE_CYCLES = 1;
  localparam int unsigned LEVEL_CYCLES_MIN = 5;
  localparam int unsigned RESOLVE_CYCLES = 4;
  localparam int unsigned OUTPUT_CYCLES = 1;
  localparam int unsigned RESULT_QUEUE_DEPTH = 128;

  // Reset tree depth
  // The reset reaches every unit through this many register stages, so the
  // units leave reset this many cycles after the rst port falls.
  localparam int unsigned RESET_STAGES = 4;

  // Reset leaf copies of each unit
  // Every copy resets one group of at most RESET_LOADS register bits, and
  // each count matches the groups of its unit's sources. A unit given fewer
  // copies, as in a unit testbench or a proof harness, spreads the copies it
  // has over its groups.
  localparam int unsigned RESET_LOADS = 32;
  localparam int unsigned CSR_RESETS = 7;
  localparam int unsigned CMD_RESETS = 6 + CSR_RESETS;
  localparam int unsigned BUILD_RESETS = 2;
  localparam int unsigned NHOP_UPD_RESETS = 1 + (GROUPS + RESET_LOADS - 1) / RESET_LOADS;
  localparam int unsigned NHOP_RESETS = 5 + NHOP_UPD_RESETS;
  localparam int unsigned EPOCH_RESETS = 3;
  localparam int unsigned LIMBO_RESETS = 2;
  localparam int unsigned NODE_RESETS = 3;
  localparam int unsigned ACL_STASH_RESETS = ACL_TABLES;
  localparam int unsigned ACL_LANE_RESETS = 1 + (ACL_TABLES + 7) / 8;
  localparam int unsigned ACL_RESETS = 1 + ACL_STASH_RESETS + LANES * ACL_LANE_RESETS;
  localparam int unsigned ACLUPD_CTL_RESETS = 1 + (ACL_TABLES + 7) / 8;
  localparam int unsigned ACLUPD_STASH_RESETS = 1 + ACL_TABLES;
  localparam int unsigned ACLUPD_STAGE_RESETS = 1 + ACL_STAGE_DEPTH;
  localparam int unsigned ACLUPD_RESETS = 5 + ACL_TABLES + (ACL_TABLES + 1) / 2 + ACLUPD_CTL_RESETS
      + ACLUPD_STASH_RESETS + ACLUPD_STAGE_RESETS;
  localparam int unsigned CNT_SLICES = 1 << ((RULE_ID_W > 10) ? RULE_ID_W - 9 : 1);
  localparam int unsigned CNT_LANE_RESETS = 1 + (CNT_SLICES + 5) / 6;
  localparam int unsigned CNT_RESETS = 1 + (CNT_BYTE_W + CNT_PKT_W + RESET_LOADS - 1) / RESET_LOADS
      + LANES * CNT_LANE_RESETS;

  // One copy per two map banks and per RESET_LOADS summary flops
  function automatic int unsigned buddy_resets(input int unsigned depth,
                                               input int unsigned max_order);
    int unsigned chunks = depth >> max_order;
    int unsigned banks = (chunks + 255) / 256;
    int unsigned words = (chunks < 64) ? 1 : chunks / 64;
    return 4 + (banks + 1) / 2 + ((max_order + 1) * words + RESET_LOADS - 1) / RESET_LOADS;
  endfunction

  // First allocator copy of a level, or the allocator total for LEVELS
  function automatic int unsigned alloc_level_reset(input int unsigned level);
    int unsigned copies = 3 + EPOCH_RESETS + LIMBO_RESETS;
    for (int unsigned below = 0; below < level; below++) begin
      copies += ((below > 0) ? NODE_RESETS : 0) + buddy_resets(RUN_DEPTH[below], MAX_ORDER);
    end
    return copies;
  endfunction

  localparam int unsigned ALLOC_RESETS = alloc_level_reset(LEVELS);

  // Key
  typedef struct packed {
    logic [KEY_RSVD_W-1:0] reserved;
    logic [15:0]           pkt_len;
    logic [2:0]            prio;
    logic [5:0]            dscp;
    logic [7:0]            protocol;
    logic [KEY_PORT_W-1:0] dst_port;
    logic [KEY_PORT_W-1:0] src_port;
    logic                  family;
    logic [VRF_W-1:0]      vrf;
    logic [ADDR_W-1:0]     src;
    logic [ADDR_W-1:0]     dst;
  } key_t;

  localparam int unsigned KEY_W = $bits(key_t);
  localparam logic FAMILY_V4 = 1'b0;
  localparam logic FAMILY_V6 = 1'b1;

  // Route target: a next hop, or an ECMP group in the low GROUP_W bits
  typedef struct packed {
    logic            ecmp;
    logic [NH_W-1:0] index;
  } target_t;

  localparam int unsigned TARGET_W = $bits(target_t);

  // Run word
  // A leaf carries the source prefix length and the target. A child carries
  // the node index at the next level in the low bits of the payload. A leaf
  // of length 0 is empty.
  localparam int unsigned RUN_PAYLOAD_W = LEN_W + TARGET_W;

  typedef struct packed {
    logic                     child;
    logic [RUN_PAYLOAD_W-1:0] payload;
  } run_t;

  localparam int unsigned RUN_W = $bits(run_t);

  typedef struct packed {
    logic [LEN_W-1:0] len;
    target_t          target;
  } leaf_t;

  // Node word
  // The top bit selects the format. A dense node holds the run bitmap in
  // the low FANOUT bits, then the base of its head block, the head block's
  // order and the base of its tail block. Run index i lies at offset i of
  // the head block when i < 2 ** order, and at offset i - 2 ** order of the
  // tail block otherwise. A sparse node holds its runs inline from bit 0
  // up, then the start entries of runs 1 and up, then the index of its
  // last run.
  localparam int unsigned DENSE_W = 1 + RUN_AW + ORDER_W + RUN_AW + FANOUT;
  localparam int unsigned SPARSE_W =
      1 + SPARSE_CNT_W + (SPARSE_RUNS - 1) * STRIDE + SPARSE_RUNS * RUN_W;
  localparam int unsigned NODE_W = (DENSE_W > SPARSE_W) ? DENSE_W : SPARSE_W;
  localparam int unsigned NODE_FMT_BIT = NODE_W - 1;
  localparam int unsigned DENSE_BITMAP_LSB = 0;
  localparam int unsigned DENSE_HEAD_LSB = FANOUT;
  localparam int unsigned DENSE_ORDER_LSB = DENSE_HEAD_LSB + RUN_AW;
  localparam int unsigned DENSE_TAIL_LSB = DENSE_ORDER_LSB + ORDER_W;
  localparam int unsigned SPARSE_RUN_LSB = 0;
  localparam int unsigned SPARSE_START_LSB = SPARSE_RUNS * RUN_W;
  localparam int unsigned SPARSE_LAST_LSB = SPARSE_START_LSB + (SPARSE_RUNS - 1) * STRIDE;

  typedef logic [NODE_W-1:0] node_t;
  localparam logic NODE_DENSE = 1'b0;
  localparam logic NODE_SPARSE = 1'b1;

  // Root entry extension, held beside the level-0 node word
  typedef struct packed {
    logic    node_valid;
    logic    dflt_valid;
    target_t dflt_target;
  } root_ext_t;

  localparam int unsigned ROOT_EXT_W = $bits(root_ext_t);

  function automatic int unsigned max_lat(input int unsigned first, input int unsigned second);
    return (first > second) ? first : second;
  endfunction

  // Pool latencies per level
  // Every copy of a table shares the table's write latency, so the lane and
  // control copies are written in one cycle. A lane read given as one copy
  // per cluster skips the cluster registers and can be a cycle shorter than
  // the write. The control copies read through their write pipe.
  typedef int unsigned level_table_t[LEVELS];

  localparam int unsigned ROOT_ENTRY_W = NODE_W + ROOT_EXT_W;

  // Lane read copies per level
  // A lane read whose request would reach more than RAM_CLUSTER_GROUPS tile
  // groups is given as one copy per cluster, each formed from its own
  // registered operands, so the cluster level costs no cycle.
  localparam int unsigned RUN_PAIRS = RUN_BANKS / 2;

  function automatic int unsigned node_read_copies(input int unsigned level);
    return (level == 0) ? ram_1r1w_clusters(ROOT_ENTRY_W, ROOTS) : ram_1r1w_clusters(NODE_W, NODE_DEPTH[level]);
  endfunction

  function automatic int unsigned run_read_copies(input int unsigned level);
    int unsigned groups;
    groups = ram_pack_groups(RUN_W, RUN_DEPTH[level] / RUN_BANKS, 2);
    return (RUN_PAIRS * groups > RAM_CLUSTER_GROUPS) ?
        RUN_PAIRS * ram_pack_clusters(RUN_W, RUN_DEPTH[level] / RUN_BANKS, 2) : 1;
  endfunction

  // Copies of the node read that a stage forms for the level below it
  function automatic int unsigned next_node_read_copies(input int unsigned level);
    return (level + 1 < LEVELS) ? node_read_copies(level + 1) : 1;
  endfunction

  // Run read copies of one bank pair, one per cluster of its lane copy
  function automatic int unsigned run_pair_copies(input int unsigned level);
    return (run_read_copies(level) > 1) ? run_read_copies(level) / RUN_PAIRS : 1;
  endfunction

  function automatic int unsigned max_node_read_copies();
    int unsigned copies;
    copies = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      copies = max_lat(copies, node_read_copies(level));
    end
    return copies;
  endfunction

  function automatic int unsigned max_run_read_copies();
    int unsigned copies;
    copies = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      copies = max_lat(copies, run_read_copies(level));
    end
    return copies;
  endfunction

  localparam int unsigned NODE_READ_COPIES = max_node_read_copies();
  localparam int unsigned RUN_READ_COPIES = max_run_read_copies();

  // Lane read copies of the next-hop and ECMP bucket tables
  // Four buckets share a lane tile word. A table of one cluster takes one
  // copy, as every table does at full size.
  localparam int unsigned NH_READ_COPIES = ram_1r1w_clusters(NH_DATA_W, NEXT_HOPS);
  localparam int unsigned BKT_READ_COPIES = ram_pack_clusters(NH_W, GROUPS * BUCKETS / 4, 4);

  function automatic level_table_t node_lat_table();
    level_table_t table_lat;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (level == 0) begin
        table_lat[level] = max_lat(ram_1r1w_lat(ROOT_ENTRY_W, ROOTS), ram_sp_lat(ROOT_ENTRY_W, ROOTS));
      end else begin
        table_lat[level] = max_lat(ram_1r1w_lat(NODE_W, NODE_DEPTH[level]),
                                   ram_sp_lat(NODE_W, NODE_DEPTH[level]));
      end
    end
    return table_lat;
  endfunction

  function automatic level_table_t node_rd_lat_table();
    level_table_t table_lat;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (level == 0) begin
        table_lat[level] = ram_1r1w_rd_lat(ROOT_ENTRY_W, ROOTS, node_read_copies(level));
      end else begin
        table_lat[level] = ram_1r1w_rd_lat(NODE_W, NODE_DEPTH[level], node_read_copies(level));
      end
    end
    return table_lat;
  endfunction

  function automatic level_table_t run_lat_table();
    level_table_t table_lat;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      table_lat[level] = max_lat(ram_pack_lat(RUN_W, RUN_DEPTH[level] / RUN_BANKS, 2),
                                 ram_sp_lat(RUN_W, RUN_DEPTH[level] / RUN_BANKS));
    end
    return table_lat;
  endfunction

  // Read copies of one pair wrapper
  // The lane's run read copies are spread over the RUN_PAIRS wrappers of the
  // lane copy, so each wrapper takes its share or a single copy.
  function automatic int unsigned run_pair_read_copies(input int unsigned level);
    return (run_read_copies(level) > RUN_PAIRS) ? run_read_copies(level) / RUN_PAIRS : 1;
  endfunction

  function automatic level_table_t run_rd_lat_table();
    level_table_t table_lat;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      table_lat[level] = ram_pack_rd_lat(RUN_W, RUN_DEPTH[level] / RUN_BANKS, 2, run_pair_read_copies(level));
    end
    return table_lat;
  endfunction

`ifdef GR_FORMAL_LAT
  // Unequal latencies for the proofs: level 0 at read 1 and write 1 for its
  // nodes, level 1 at read 3 and write 2, and the run pools the other way
  localparam level_table_t NODE_WR_LAT = '{1, 2};
  localparam level_table_t NODE_RD_LAT = '{1, 3};
  localparam level_table_t RUN_WR_LAT = '{2, 1};
  localparam level_table_t RUN_RD_LAT = '{3, 1};
`elsif GR_TB_LAT
  // Unequal latencies at full size for the rebuilder's testbench only. Some
  // write latencies exceed the gaps between the rebuilder's own steps.
  localparam level_table_t NODE_WR_LAT = '{1, 9, 2, 1, 3, 1, 2, 1, 1, 2, 1, 3, 1, 2, 1, 9};
  localparam level_table_t NODE_RD_LAT = NODE_WR_LAT;
  localparam level_table_t RUN_WR_LAT = '{9, 1, 3, 2, 1, 9, 1, 2, 3, 1, 2, 1, 9, 1, 2, 1};
  localparam level_table_t RUN_RD_LAT = RUN_WR_LAT;
`elsif GR_TREE_POOLS
  // Put a register inside the read tree of the level-1 node lane copies
  // A read latency one above the write latency leaves exactly one stage
  // after the tiles, and the wrappers place it inside the tree. The level
  // stage grows to six cycles.
  localparam int unsigned TREE_REG_LEVEL = 1;

  function automatic level_table_t node_tree_reg_table();
    level_table_t write_lat;
    level_table_t table_lat;
    write_lat = node_lat_table();
    table_lat = node_rd_lat_table();
    table_lat[TREE_REG_LEVEL] = write_lat[TREE_REG_LEVEL] + 1;
    return table_lat;
  endfunction

  localparam level_table_t NODE_WR_LAT = node_lat_table();
  localparam level_table_t NODE_RD_LAT = node_tree_reg_table();
  localparam level_table_t RUN_WR_LAT = run_lat_table();
  localparam level_table_t RUN_RD_LAT = run_rd_lat_table();
`else
  localparam level_table_t NODE_WR_LAT = node_lat_table();
  localparam level_table_t NODE_RD_LAT = node_rd_lat_table();
  localparam level_table_t RUN_WR_LAT = run_lat_table();
  localparam level_table_t RUN_RD_LAT = run_rd_lat_table();
`endif
  localparam level_table_t NODE_CTL_RD_LAT = NODE_WR_LAT;
  localparam level_table_t RUN_CTL_RD_LAT = RUN_WR_LAT;

  // Level stage timing
  // Levels 1 and up present their node read one cycle ahead of the token.
  // The first popcount part is taken on the node word in the cycle it
  // arrives, unless the stage would be shorter than LEVEL_CYCLES_MIN. The
  // word then waits in pad registers. The token is registered at least
  // once before the popcount.
  function automatic int unsigned node_lead(input int unsigned level);
    return (level == 0) ? 0 : 1;
  endfunction

  function automatic int unsigned node_arrive(input int unsigned level);
    return NODE_RD_LAT[level] - node_lead(level);
  endfunction

  function automatic int unsigned node_pad(input int unsigned level);
    int unsigned bare;
    int unsigned pad;
    bare = node_arrive(level) + 2 + RUN_RD_LAT[level];
    pad  = (bare < LEVEL_CYCLES_MIN) ? LEVEL_CYCLES_MIN - bare : 0;
    if (node_arrive(level) + pad < 1) begin
      pad = 1 - node_arrive(level);
    end
    return pad;
  endfunction

  // Cycle of the first popcount part, counted from the token's arrival
  function automatic int unsigned part_cycle(input int unsigned level);
    return node_arrive(level) + node_pad(level);
  endfunction

  function automatic int unsigned level_cycles(input int unsigned level);
    return part_cycle(level) + 2 + RUN_RD_LAT[level];
  endfunction

  // Cycles of the stages before a level
  function automatic int unsigned level_start(input int unsigned level);
    int unsigned cycles;
    cycles = 0;
    for (int unsigned below = 0; below < level; below++) begin
      cycles += level_cycles(below);
    end
    return cycles;
  endfunction

  localparam int unsigned WALK_CYCLES = level_start(LEVELS);
  localparam int unsigned LATENCY = INTAKE_CYCLES + WALK_CYCLES + RESOLVE_CYCLES + OUTPUT_CYCLES;
  // Cycles from intake to the next-hop read, the last table read
  localparam int unsigned DRAIN_CYCLES = LATENCY - OUTPUT_CYCLES;

  // Lookup token passed from stage to stage
  // While done is clear, run holds the child pointer into the next level.
  typedef struct packed {
    logic [ADDR_W-1:0]   dst;
    logic [VRF_W-1:0]    vrf;
    logic                family;
    logic [2:0]          prio;
    logic [BUCKET_W-1:0] bucket;
    logic [EPOCH_W-1:0]  epoch;
    logic                done;
    run_t                run;
    logic                dflt_valid;
    target_t             dflt_target;
  } lookup_t;

  // ACL rule
  typedef enum logic [1:0] {
    ACT_PERMIT   = 2'd0,
    ACT_DENY     = 2'd1,
    ACT_REDIRECT = 2'd2,
    ACT_REMARK   = 2'd3
  } acl_action_e;

  // Prefixes are held masked to their lengths. IPv4 uses the low V4_ADDR_W
  // bits of each address. Port ranges are inclusive. The higher rank wins.
  typedef struct packed {
    logic [VRF_W-1:0]       vrf;
    logic                   family;
    logic [ADDR_W-1:0]      src;
    logic [LEN_W-1:0]       src_len;
    logic [ADDR_W-1:0]      dst;
    logic [LEN_W-1:0]       dst_len;
    logic [KEY_PORT_W-1:0]  sport_lo;
    logic [KEY_PORT_W-1:0]  sport_hi;
    logic [KEY_PORT_W-1:0]  dport_lo;
    logic [KEY_PORT_W-1:0]  dport_hi;
    logic [7:0]             protocol;
    logic                   protocol_any;
    logic [5:0]             dscp;
    logic                   dscp_any;
    logic [2:0]             prio;
    logic                   prio_any;
    logic [RULE_PRIO_W-1:0] rank;
    logic [RULE_ID_W-1:0]   id;
    acl_action_e            action;
    target_t                target;
    logic [2:0]             tclass;
  } acl_rule_t;

  // Slot state
  // A staged insert is visible while gen equals the committed generation,
  // a staged delete while it differs.
  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_LIVE = 2'd1,
    SLOT_INS  = 2'd2,
    SLOT_DEL  = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    logic        gen;
    acl_rule_t   rule;
  } acl_slot_t;

  typedef acl_slot_t [ACL_SLOTS-1:0] acl_bucket_t;

  localparam int unsigned ACL_SLOT_BITS = $bits(acl_slot_t);
  localparam int unsigned ACL_BUCKET_BITS = $bits(acl_bucket_t);

  // ACL bucket table latencies
  // The lane copies and the control copy share one write latency, so they
  // are written in one cycle. The lane copies read at the natural latency
  // of one read copy per cluster, which can be a cycle below the write
  // latency. The control copy is single-port and reads through its write
  // pipe.
  localparam int unsigned ACL_READ_COPIES = ram_1r1w_clusters(ACL_BUCKET_BITS, ACL_BUCKETS);

`ifdef GR_FORMAL_LAT
  localparam int unsigned ACL_WR_LAT = 2;
  localparam int unsigned ACL_RD_LAT = 3;
`elsif GR_TB_ACL_LAT
  // One latency for reads and writes, set by the rule engine's testbench
  localparam int unsigned ACL_WR_LAT = `GR_TB_ACL_LAT;
  localparam int unsigned ACL_RD_LAT = `GR_TB_ACL_LAT;
`else
  localparam int unsigned ACL_WR_LAT = max_lat(ram_1r1w_lat(ACL_BUCKET_BITS, ACL_BUCKETS),
                                               ram_sp_lat(ACL_BUCKET_BITS, ACL_BUCKETS));
  localparam int unsigned ACL_RD_LAT = ram_1r1w_rd_lat(ACL_BUCKET_BITS, ACL_BUCKETS, ACL_READ_COPIES);
`endif
  localparam int unsigned ACL_CTL_RD_LAT = ACL_WR_LAT;

  // Tuple of one table, also the layout of its ACL_TUPLE register
  typedef struct packed {
    logic             dport_exact;
    logic             sport_exact;
    logic             protocol_exact;
    logic             family;
    logic [LEN_W-1:0] dst_len;
    logic [LEN_W-1:0] src_len;
  } acl_tuple_t;

  localparam logic [31:0] ACL_HASH_SEED = 32'hFFFF_FFFF;
  localparam int unsigned ACL_HASH_W = VRF_W + 1 + 2 * ACL_FOLD_W + 8 + 2 * KEY_PORT_W;

  // ACL result, aligned with the token at the resolve stage
  typedef struct packed {
    logic                 hit;
    acl_action_e          action;
    target_t              target;
    logic [2:0]           tclass;
    logic [RULE_ID_W-1:0] rule_id;
  } acl_res_t;

  // Result
  typedef enum logic [1:0] {
    STATUS_MISS = 2'd0,
    STATUS_HIT  = 2'd1,
    STATUS_DENY = 2'd2
  } status_e;

  typedef struct packed {
    logic [NH_DATA_W-1:0]  nh_data;
    logic [RES_RSVD_W-1:0] reserved;
    logic [GROUP_W-1:0]    group;
    logic [15:0]           acl_rule;
    logic [NH_W-1:0]       nh_index;
    logic [LEN_W-1:0]      len;
    logic                  is_default;
    logic [2:0]            tclass;
    logic                  acl_hit;
    logic                  ecmp;
    status_e               status;
  } result_t;

  localparam int unsigned RESULT_W = $bits(result_t);

  // Commands
  localparam int unsigned CMD_W = 128;
  localparam int unsigned TAG_W = 16;

  typedef enum logic [7:0] {
    OP_ROUTE_ADD    = 8'h01,
    OP_ROUTE_DEL    = 8'h02,
    OP_NH_WRITE     = 8'h10,
    OP_ECMP_BUCKET  = 8'h11,
    OP_ECMP_ADD     = 8'h12,
    OP_ECMP_REMOVE  = 8'h13,
    OP_ECMP_REPLACE = 8'h14,
    OP_BARRIER      = 8'h20,
    OP_ACL_INSERT   = 8'h30,
    OP_ACL_DELETE   = 8'h31,
    OP_ACL_COMMIT   = 8'h32,
    OP_ACL_DISCARD  = 8'h33,
    OP_ACL_TUPLE    = 8'h34,
    OP_CNT_READ     = 8'h40
  } opcode_e;

  typedef enum logic [7:0] {
    ERR_NONE          = 8'd0,
    ERR_BAD_OPCODE    = 8'd1,
    ERR_BAD_FRAME     = 8'd2,
    ERR_BAD_FIELD     = 8'd3,
    ERR_TOO_LARGE     = 8'd4,
    ERR_POOL_FULL     = 8'd5,
    ERR_UNSUPPORTED   = 8'd6,
    ERR_NOT_FOUND     = 8'd7,
    ERR_TABLE_FULL    = 8'd8,
    ERR_STAGE_FULL    = 8'd9,
    ERR_NOT_MEMBER    = 8'd10,
    ERR_GROUP_FULL    = 8'd11,
    ERR_MEMBER_EXISTS = 8'd12,
    ERR_RULE_EXISTS   = 8'd13,
    ERR_TABLE_BUSY    = 8'd14
  } error_e;

  // Decoded command, as dispatched to an engine
  typedef struct packed {
    opcode_e              opcode;
    logic [TAG_W-1:0]     tag;
    logic [VRF_W-1:0]     vrf;
    logic                 family;
    logic [LEN_W-1:0]     len;
    target_t              target;
    logic [LEN_W-1:0]     cover_len;
    logic [ADDR_W-1:0]    prefix;
    logic [NH_W-1:0]      nh_index;
    logic [NH_DATA_W-1:0] nh_data;
    logic [GROUP_W-1:0]   group;
    logic [BUCKET_W-1:0]  bucket;
    logic [NH_W-1:0]      member;
    logic [NH_W-1:0]      member_new;
    logic [ACL_TABLE_W-1:0] acl_table;
    acl_tuple_t           acl_tuple;
    acl_rule_t            acl_rule;
  } cmd_t;

  // Completion
  // A counter read returns its byte count in data[79:32] and its packet
  // count in data[31:0].
  typedef struct packed {
    logic [79:0]      data;
    logic [10:0]      reserved;
    logic [3:0]       level;
    logic             no_change;
    error_e           code;
    opcode_e          opcode;
    logic [TAG_W-1:0] tag;
  } cpl_t;

  localparam int unsigned CPL_W = $bits(cpl_t);

  // Allocator block descriptor
  typedef enum logic {
    BLK_NODE = 1'b0,
    BLK_RUN  = 1'b1
  } blk_kind_e;

  typedef struct packed {
    blk_kind_e          kind;
    logic [LEVEL_W-1:0] level;
    logic [ORDER_W-1:0] order;
    logic [RUN_AW-1:0]  addr;
  } blk_t;

  // Run word helpers
  function automatic run_t run_leaf(input logic [LEN_W-1:0] len, input target_t target);
    leaf_t leaf;
    leaf.len = len;
    leaf.target = target;
    return '{child: 1'b0, payload: leaf};
  endfunction

  function automatic run_t run_child(input logic [NODE_AW-1:0] index);
    return '{child: 1'b1, payload: RUN_PAYLOAD_W'(index)};
  endfunction

  function automatic leaf_t run_as_leaf(input run_t run);
    return leaf_t'(run.payload);
  endfunction

  function automatic logic [NODE_AW-1:0] run_as_child(input run_t run);
    return run.payload[NODE_AW-1:0];
  endfunction

  // Node word helpers
  function automatic logic node_is_sparse(input node_t node);
    return node[NODE_FMT_BIT];
  endfunction

  function automatic logic [FANOUT-1:0] dense_bitmap(input node_t node);
    return node[DENSE_BITMAP_LSB+:FANOUT];
  endfunction

  function automatic logic [RUN_AW-1:0] dense_head(input node_t node);
    return node[DENSE_HEAD_LSB+:RUN_AW];
  endfunction

  function automatic logic [ORDER_W-1:0] dense_order(input node_t node);
    return node[DENSE_ORDER_LSB+:ORDER_W];
  endfunction

  function automatic logic [RUN_AW-1:0] dense_tail(input node_t node);
    return node[DENSE_TAIL_LSB+:RUN_AW];
  endfunction

  function automatic node_t dense_word(input logic [FANOUT-1:0] bitmap,
                                       input logic [RUN_AW-1:0] head,
                                       input logic [ORDER_W-1:0] order,
                                       input logic [RUN_AW-1:0] tail);
    node_t word;
    word = '0;
    word[NODE_FMT_BIT] = NODE_DENSE;
    word[DENSE_BITMAP_LSB+:FANOUT] = bitmap;
    word[DENSE_HEAD_LSB+:RUN_AW] = head;
    word[DENSE_ORDER_LSB+:ORDER_W] = order;
    word[DENSE_TAIL_LSB+:RUN_AW] = tail;
    return word;
  endfunction

  // Run pool address of run index `index` of a dense node
  // This function and the two below return only at their end. Verilator
  // places a branch's coverage counter after the branch's last statement,
  // so a branch that ends in a return is never counted.
  function automatic logic [RUN_AW-1:0] dense_run_addr(input node_t node,
                                                       input logic [STRIDE-1:0] index);
    logic [  STRIDE:0] size;
    logic [RUN_AW-1:0] addr;
    size = (STRIDE + 1)'(1) << dense_order(node);
    if ((STRIDE + 1)'(index) >= size) begin
      addr = dense_tail(node) + RUN_AW'((STRIDE + 1)'(index) - size);
    end else begin
      addr = dense_head(node) + RUN_AW'(index);
    end
    return addr;
  endfunction

  // Run pool row of run group `group`, the run indexes RUN_BANKS group to
  // RUN_BANKS group + RUN_BANKS - 1. A head block holds at least
  // RUN_BANKS words, so a group lies in one block. Run index
  // RUN_BANKS group + j is in bank dense_run_swap(node, group) ^ j, which
  // differs from j only in a tail block of fewer than RUN_BANKS words.
  function automatic logic [RUN_ROW_AW-1:0] dense_run_row(
      input node_t node, input logic [STRIDE-RUN_BANK_W-1:0] group);
    logic [RUN_AW-1:0] addr;
    addr = dense_run_addr(node, {group, RUN_BANK_W'(0)});
    return addr[RUN_AW-1:RUN_BANK_W];
  endfunction

  function automatic logic [RUN_BANK_W-1:0] dense_run_swap(
      input node_t node, input logic [STRIDE-RUN_BANK_W-1:0] group);
    logic [RUN_AW-1:0] addr;
    addr = dense_run_addr(node, {group, RUN_BANK_W'(0)});
    return addr[RUN_BANK_W-1:0];
  endfunction

  // Move a row of run words and its mask between run order and bank order
  // Entry j of either order is entry j ^ swap of the other, so one call
  // serves a row read and a row write alike.
  function automatic void run_row_swap(input logic [RUN_BANK_W-1:0] swap,
                                       input logic [RUN_BANKS-1:0] mask,
                                       input run_t [RUN_BANKS-1:0] row,
                                       output logic [RUN_BANKS-1:0] swapped_mask,
                                       output run_t [RUN_BANKS-1:0] swapped_row);
    for (int unsigned bank = 0; bank < RUN_BANKS; bank++) begin
      swapped_mask[bank] = mask[RUN_BANK_W'(bank)^swap];
      swapped_row[bank]  = row[RUN_BANK_W'(bank)^swap];
    end
  endfunction

  // Block orders of a run array of `count` runs, 1 to FANOUT
  // The head block is the largest power of two not above the count, the
  // tail the smallest power of two that holds the rest.
  function automatic logic [ORDER_W-1:0] head_order(input logic [STRIDE:0] count);
    logic [ORDER_W-1:0] order;
    order = '0;
    for (int unsigned bit_index = 0; bit_index <= STRIDE; bit_index++) begin
      if (count[bit_index]) begin
        order = ORDER_W'(bit_index);
      end
    end
    return order;
  endfunction

  function automatic logic [ORDER_W-1:0] block_order(input logic [STRIDE:0] count);
    logic [ORDER_W-1:0] order;
    order = ORDER_W'(MAX_ORDER);
    for (int unsigned candidate = MAX_ORDER + 1; candidate > 0; candidate--) begin
      if (((STRIDE + 2)'(1) << (candidate - 1)) >= (STRIDE + 2)'(count)) begin
        order = ORDER_W'(candidate - 1);
      end
    end
    return order;
  endfunction

  function automatic logic [STRIDE:0] tail_count(input logic [STRIDE:0] count);
    return count - ((STRIDE + 1)'(1) << head_order(count));
  endfunction

  function automatic run_t sparse_run(input node_t node, input int unsigned index);
    return run_t'(node[SPARSE_RUN_LSB+index*RUN_W+:RUN_W]);
  endfunction

  // Start entry of run `index`, for index 1 and up
  function automatic logic [STRIDE-1:0] sparse_start(input node_t node, input int unsigned index);
    return node[SPARSE_START_LSB+(index-1)*STRIDE+:STRIDE];
  endfunction

  function automatic logic [SPARSE_CNT_W-1:0] sparse_last(input node_t node);
    return node[SPARSE_LAST_LSB+:SPARSE_CNT_W];
  endfunction

  // Key slice used at a level
  // IPv6 walks the address from its top bit, IPv4 from bit V4_ADDR_W-1.
  function automatic logic [STRIDE-1:0] level_slice(input logic [ADDR_W-1:0] dst,
                                                    input logic family,
                                                    input int unsigned level);
    int unsigned top;
    logic [STRIDE-1:0] slice;
    top = (family == FAMILY_V6) ? ADDR_W : V4_ADDR_W;
    if (STRIDE * (level + 1) > top) begin
      slice = '0;
    end else begin
      slice = dst[top-STRIDE*(level+1)+:STRIDE];
    end
    return slice;
  endfunction

  // Number of levels that a family uses
  function automatic int unsigned family_levels(input logic family);
    return (family == FAMILY_V6) ? LEVELS : V4_LEVELS;
  endfunction

  function automatic logic [LEN_W-1:0] family_max_len(input logic family);
    return (family == FAMILY_V6) ? LEN_W'(ADDR_W) : LEN_W'(V4_ADDR_W);
  endfunction

  // Mask of the leading `len` bits of a family's address
  function automatic logic [ADDR_W-1:0] prefix_mask(input logic family,
                                                    input logic [LEN_W-1:0] len);
    logic [ADDR_W-1:0] v6_mask;
    logic [V4_ADDR_W-1:0] v4_mask;
    v6_mask = ~({ADDR_W{1'b1}} >> len);
    v4_mask = ~({V4_ADDR_W{1'b1}} >> len);
    return (family == FAMILY_V6) ? v6_mask : ADDR_W'(v4_mask);
  endfunction

  // ACL slot visibility under a committed generation
  function automatic logic acl_slot_visible(input acl_slot_t slot, input logic committed_gen);
    logic visible;
    unique case (slot.state)
      SLOT_LIVE: visible = 1'b1;
      SLOT_INS: visible = slot.gen == committed_gen;
      SLOT_DEL: visible = slot.gen != committed_gen;
      default: visible = 1'b0;
    endcase
    return visible;
  endfunction

  // Fold a masked address into ACL_FOLD_W bits by XOR of its words
  function automatic logic [ACL_FOLD_W-1:0] acl_fold(input logic [ADDR_W-1:0] addr);
    logic [ACL_FOLD_W-1:0] folded;
    folded = '0;
    for (int unsigned word = 0; word < ADDR_W / ACL_FOLD_W; word++) begin
      folded ^= addr[word*ACL_FOLD_W+:ACL_FOLD_W];
    end
    return folded;
  endfunction

  // Hash input of an ACL key under a table's tuple
  // The same vector is formed from a lookup key and from a rule, so a rule
  // and every key that it matches land in the same buckets.
  function automatic logic [ACL_HASH_W-1:0] acl_hash_input(
      input acl_tuple_t tuple, input logic [VRF_W-1:0] vrf, input logic [ADDR_W-1:0] src,
      input logic [ADDR_W-1:0] dst, input logic [7:0] protocol,
      input logic [KEY_PORT_W-1:0] sport, input logic [KEY_PORT_W-1:0] dport);
    return {
      vrf,
      tuple.family,
      acl_fold(src & prefix_mask(tuple.family, tuple.src_len)),
      acl_fold(dst & prefix_mask(tuple.family, tuple.dst_len)),
      tuple.protocol_exact ? protocol : 8'd0,
      tuple.sport_exact ? sport : KEY_PORT_W'(0),
      tuple.dport_exact ? dport : KEY_PORT_W'(0)
    };
  endfunction

  // Bucket of one way from the 32-bit hash
  // Way 0 takes the low half and way 1 the high half, scaled by the bucket
  // count. For 144 buckets the product is two shifted adds.
  function automatic logic [ACL_BUCKET_AW-1:0] acl_bucket(input logic [31:0] hash, input logic way);
    logic [15:0] half;
    logic [16+ACL_BUCKET_AW-1:0] scaled;
    half = way ? hash[31:16] : hash[15:0];
    scaled = (16 + ACL_BUCKET_AW)'(half) * (16 + ACL_BUCKET_AW)'(ACL_BUCKETS);
    return scaled[16+:ACL_BUCKET_AW];
  endfunction

endpackage
