// Next-hop resolve of one lane

module gr_nhop_lane
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    // Four buckets to a lane tile word, RUN_BANKS to a control row
    parameter int unsigned BKT_WR_LAT = max_lat(
        ram_pack_lat(NH_W, GROUPS * BUCKETS / 4, 4), ram_sp_lat(NH_W, GROUPS * BUCKETS / RUN_BANKS)
    ),
    parameter int unsigned BKT_COPIES = BKT_READ_COPIES,
    parameter int unsigned BKT_RD_LAT = ram_pack_rd_lat(NH_W, GROUPS * BUCKETS / 4, 4, BKT_COPIES),
    parameter int unsigned NH_WR_LAT = ram_1r1w_lat(NH_DATA_W, NEXT_HOPS),
    parameter int unsigned NH_COPIES = NH_READ_COPIES,
    parameter int unsigned NH_RD_LAT = ram_1r1w_rd_lat(NH_DATA_W, NEXT_HOPS, NH_COPIES)
) (
    input logic clk,
    input logic rst,

    // Token from the last level and its ACL result
    input logic     in_valid,
    // Address, VRF and family are spent by the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t  in_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input acl_res_t acl,

    // Token of the next cycle, for the bucket read copies
    // Only a table of several clusters takes it.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    ahead_valid,
    input lookup_t ahead_token,
    /* verilator lint_on UNUSEDSIGNAL */

    // ECMP bucket read, one copy per cluster
    input  logic [    GROUPS-1:0]                group_live,
    output logic [BKT_COPIES-1:0]                bkt_re,
    output logic [BKT_COPIES-1:0][BUCKET_AW-1:0] bkt_addr,
    input  logic [      NH_W-1:0]                bkt_rdata,

    // Next-hop read, one copy per cluster
    output logic [NH_COPIES-1:0]           nh_re,
    output logic [NH_COPIES-1:0][NH_W-1:0] nh_addr,
    input  logic [NH_DATA_W-1:0]           nh_rdata,

    // Epoch release at the last table read
    output logic               release_valid,
    output logic [EPOCH_W-1:0] release_epoch,

    // Result
    output logic    out_valid,
    output result_t out_result
);

  // Resolve state carried from stage to stage
  typedef struct packed {
    status_e            status;
    logic               ecmp;
    logic               acl_hit;
    logic [2:0]         tclass;
    logic               is_default;
    logic [LEN_W-1:0]   len;
    logic [NH_W-1:0]    nh_index;
    logic [15:0]        acl_rule;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
  } resolve_t;

  // Place the table reads in the four resolve cycles
  // The bucket is read on arrival and the next hop two cycles later, with
  // each read's data used in the cycle it returns. Data that returns a
  // cycle early is held. A tile samples a read with the writes of its cycle
  // when the read latency is at least the write latency, and RD_LAT - 1
  // cycles after the read when it is lower.
  localparam int unsigned BKT_SAMPLE = ((BKT_RD_LAT < BKT_WR_LAT) ? BKT_RD_LAT : BKT_WR_LAT) - 1;
  localparam int unsigned NH_SAMPLE = ((NH_RD_LAT < NH_WR_LAT) ? NH_RD_LAT : NH_WR_LAT) - 1;
  localparam bit GUARD_AT_MERGE = (BKT_SAMPLE == 0);
  localparam bit BUCKET_HELD = (BKT_RD_LAT == 1);
  localparam bit NH_HELD = (NH_RD_LAT == 1);
  localparam bit RELEASE_AT_READ = (NH_SAMPLE == 0);

  // Stop the build where a read would not fit the resolve stage
  if ((BKT_RD_LAT == 0) || (BKT_RD_LAT > 2)) begin : g_bad_bucket_latency
    $error("bucket read latency %0d does not fit the resolve stage", BKT_RD_LAT);
  end

  if ((NH_RD_LAT == 0) || (NH_RD_LAT > 2)) begin : g_bad_nh_latency
    $error("next-hop read latency %0d does not fit the resolve stage", NH_RD_LAT);
  end

  leaf_t                    leaf;
  logic                     route_found;
  target_t                  route_target;
  logic                     acl_deny;
  logic                     acl_redirect;
  logic                     acl_remark;
  target_t                  use_target;
  logic                     route_ecmp;
  logic     [    LEN_W-1:0] route_len;
  logic                     route_default;
  logic     [  GROUP_W-1:0] route_group;
  logic                     group_ok;
  resolve_t                 pick;
  // Where the reads come as copies, only the checker reads the merged ones
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     bucket_re;
  logic     [BUCKET_AW-1:0] bucket_addr;
  logic                     nh_request;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     bucket_valid;
  resolve_t                 bucket_stage;
  resolve_t                 bucket_next;
  logic                     nh_valid;
  resolve_t                 nh_stage;
  logic     [     NH_W-1:0] bucket_word;
  logic     [     NH_W-1:0] nh_pick;
  logic                     format_valid;
  resolve_t                 format_stage;
  // The epoch is released before the result leaves
  /* verilator lint_off UNUSEDSIGNAL */
  resolve_t                 out_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [NH_DATA_W-1:0] nh_data;

  // Choose the leaf or the VRF default
  assign leaf = run_as_leaf(in_token.run);

  always_comb begin
    route_found   = 1'b0;
    route_default = 1'b0;
    route_len     = '0;
    route_target  = in_token.dflt_target;
    if (in_token.done && !in_token.run.child && (leaf.len != '0)) begin
      route_found  = 1'b1;
      route_len    = leaf.len;
      route_target = leaf.target;
    end else if (in_token.dflt_valid) begin
      route_found   = 1'b1;
      route_default = 1'b1;
    end
  end

  // Apply the ACL next-hop override before the ECMP read
  // An override forwards even when no route matched, with length 0.
  assign acl_deny     = acl.hit && (acl.action == ACT_DENY);
  assign acl_redirect = acl.hit && (acl.action == ACT_REDIRECT);
  assign acl_remark   = acl.hit && (acl.action == ACT_REMARK);
  assign use_target   = acl_redirect ? acl.target : route_target;
  assign route_ecmp   = use_target.ecmp;
  assign route_group  = use_target.index[GROUP_W-1:0];

  // Sample the live bit in the cycle the bucket tile is sampled
  // A group goes live only after its bucket writes reach the array, and a
  // later sample of the bit could pair a live group with a stale bucket.
  if (GUARD_AT_MERGE) begin : g_guard_merge
    assign group_ok = !route_ecmp || group_live[route_group];
  end else begin : g_guard_stage
    assign group_ok = 1'b1;
  end

  // Merge route and ACL into the first stage
  always_comb begin
    pick          = '0;
    pick.acl_hit  = acl.hit;
    pick.acl_rule = acl.hit ? 16'(acl.rule_id) : '0;
    pick.tclass   = acl_remark ? acl.tclass : in_token.prio;
    pick.epoch    = in_token.epoch;
    if (acl_deny) begin
      pick.status = STATUS_DENY;
    end else if ((route_found || acl_redirect) && group_ok) begin
      pick.status     = STATUS_HIT;
      pick.ecmp       = route_ecmp;
      pick.is_default = route_default;
      pick.len        = route_len;
      pick.nh_index   = use_target.index;
      pick.group      = route_ecmp ? route_group : '0;
    end else begin
      pick.status = STATUS_MISS;
    end
  end

  // Read the bucket of an ECMP hit straight from the merge
  assign bucket_re   = in_valid && (pick.status == STATUS_HIT) && pick.ecmp;
  assign bucket_addr = {route_group, in_token.bucket};

  if (BKT_COPIES == 1) begin : g_bucket_single
    assign bkt_re[0]   = bucket_re;
    assign bkt_addr[0] = bucket_addr;
  end else begin : g_bucket_copies
    // Repeat the token register and the merge once per copy
    // Each copy drives the tile groups of one cluster, so no net of the
    // request spans the clusters. The token copies load from the last
    // level's next token, as the token register does, and the ACL result
    // fans out to the copies only.
    for (genvar copy = 0; copy < BKT_COPIES; copy++) begin : g_copy
      (* keep *) logic                 valid_q;
      (* keep *) run_t                 run_q;
      (* keep *) logic                 done_q;
      (* keep *) logic                 dflt_valid_q;
      (* keep *) target_t              dflt_target_q;
      (* keep *) logic  [BUCKET_W-1:0] bucket_q;
      (* keep *) leaf_t                leaf_word;
      (* keep *) logic                 found;
      (* keep *) target_t              target;
      (* keep *) logic                 request;

      (* keep *) always_ff @(posedge clk) begin
        if (rst) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= ahead_valid;
        end
      end

      (* keep *) always_ff @(posedge clk) begin
        if (ahead_valid) begin
          run_q         <= ahead_token.run;
          done_q        <= ahead_token.done;
          dflt_valid_q  <= ahead_token.dflt_valid;
          dflt_target_q <= ahead_token.dflt_target;
          bucket_q      <= ahead_token.bucket;
        end
      end

      (* keep *) always_comb begin
        leaf_word = run_as_leaf(run_q);
        found     = dflt_valid_q;
        target    = dflt_target_q;
        if (done_q && !run_q.child && (leaf_word.len != '0)) begin
          found  = 1'b1;
          target = leaf_word.target;
        end
        if (acl_redirect) begin
          found  = 1'b1;
          target = acl.target;
        end
        request = valid_q && !acl_deny && found && target.ecmp &&
            (!GUARD_AT_MERGE || group_live[target.index[GROUP_W-1:0]]);
      end

      assign bkt_re[copy]   = request;
      assign bkt_addr[copy] = {target.index[GROUP_W-1:0], bucket_q};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_valid <= 1'b0;
      nh_valid     <= 1'b0;
      format_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      bucket_valid <= in_valid;
      nh_valid     <= bucket_valid;
      format_valid <= nh_valid;
      out_valid    <= format_valid;
    end
  end

  // Drop a hit through a group that was not live at the bucket sample
  always_comb begin
    bucket_next = bucket_stage;
    if (!GUARD_AT_MERGE && (bucket_stage.status == STATUS_HIT) && bucket_stage.ecmp
        && !group_live[bucket_stage.group]) begin
      bucket_next.status     = STATUS_MISS;
      bucket_next.ecmp       = 1'b0;
      bucket_next.is_default = 1'b0;
      bucket_next.len        = '0;
      bucket_next.nh_index   = '0;
      bucket_next.group      = '0;
    end
  end

  // Take the bucket's next hop as it returns from the tile
  if (BUCKET_HELD) begin : g_bucket_held
    always_ff @(posedge clk) begin
      bucket_word <= bkt_rdata;
    end
  end else begin : g_bucket_direct
    assign bucket_word = bkt_rdata;
  end

  assign nh_pick = nh_stage.ecmp ? bucket_word : nh_stage.nh_index;

  always_ff @(posedge clk) begin
    bucket_stage <= pick;
    nh_stage     <= bucket_next;
    format_stage <= nh_stage;
    format_stage.nh_index <= nh_pick;
    out_stage    <= format_stage;
  end

  // Read the next hop, the last table read of the lookup
  // The epoch is released in the cycle the next-hop tile samples the read.
  assign nh_request = nh_valid && (nh_stage.status == STATUS_HIT);

  if (NH_COPIES == 1) begin : g_nh_single
    assign nh_re[0]   = nh_request;
    assign nh_addr[0] = nh_pick;
  end else begin : g_nh_copies
    // Register the next-hop operands once per copy
    // Each copy picks between the returning bucket word and its own index
    // for the tile groups of one cluster.
    for (genvar copy = 0; copy < NH_COPIES; copy++) begin : g_copy
      (* keep *) logic            hit_q;
      (* keep *) logic            ecmp_q;
      (* keep *) logic [NH_W-1:0] index_q;

      (* keep *) always_ff @(posedge clk) begin
        if (rst) begin
          hit_q <= 1'b0;
        end else begin
          hit_q <= bucket_valid && (bucket_next.status == STATUS_HIT);
        end
      end

      (* keep *) always_ff @(posedge clk) begin
        ecmp_q  <= bucket_next.ecmp;
        index_q <= bucket_next.nh_index;
      end

      assign nh_re[copy]   = hit_q;
      assign nh_addr[copy] = ecmp_q ? bucket_word : index_q;
    end
  end

  if (RELEASE_AT_READ) begin : g_release_read
    assign release_valid = nh_valid;
    assign release_epoch = nh_stage.epoch;
  end else begin : g_release_sample
    assign release_valid = format_valid;
    assign release_epoch = format_stage.epoch;
  end

  // Hold the next hop's data where it returns a cycle early
  if (NH_HELD) begin : g_nh_held
    always_ff @(posedge clk) begin
      nh_data <= nh_rdata;
    end
  end else begin : g_nh_direct
    assign nh_data = nh_rdata;
  end

  // Format the result on its way into the queue
  always_comb begin
    out_result            = '0;
    out_result.status     = out_stage.status;
    out_result.ecmp       = out_stage.ecmp;
    out_result.acl_hit    = out_stage.acl_hit;
    out_result.tclass     = out_stage.tclass;
    out_result.is_default = out_stage.is_default;
    out_result.len        = out_stage.len;
    out_result.nh_index   = out_stage.nh_index;
    out_result.acl_rule   = out_stage.acl_rule;
    out_result.group      = out_stage.group;
    if (out_stage.status == STATUS_HIT) begin
      out_result.nh_data = nh_data;
    end
  end

endmodule
