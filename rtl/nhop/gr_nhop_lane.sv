// Next-hop resolve of one lane

module gr_nhop_lane
  import gr_pkg::*;
(
    input logic clk,
    input logic rst,

    // Token from the last level and its ACL result
    input logic     in_valid,
    // Address, VRF and family are spent by the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t  in_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input acl_res_t acl,

    // ECMP bucket read
    input  logic [   GROUPS-1:0] group_live,
    output logic                 bkt_re,
    output logic [BUCKET_AW-1:0] bkt_addr,
    input  logic [     NH_W-1:0] bkt_rdata,

    // Next-hop read
    output logic                 nh_re,
    output logic [     NH_W-1:0] nh_addr,
    input  logic [NH_DATA_W-1:0] nh_rdata,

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

  leaf_t                  leaf;
  logic                   route_found;
  target_t                route_target;
  logic                   acl_deny;
  logic                   acl_redirect;
  logic                   acl_remark;
  target_t                use_target;
  logic                   route_ecmp;
  logic     [  LEN_W-1:0] route_len;
  logic                   route_default;
  logic     [GROUP_W-1:0] route_group;
  logic                   group_ok;
  resolve_t               pick;

  logic                   bucket_valid;
  resolve_t               bucket_stage;
  logic                   nh_valid;
  resolve_t               nh_stage;
  logic                   format_valid;
  // The epoch leaves one stage before the format stage
  /* verilator lint_off UNUSEDSIGNAL */
  resolve_t               format_stage;
  /* verilator lint_on UNUSEDSIGNAL */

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
  assign group_ok     = !route_ecmp || group_live[route_group];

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

  // Read the bucket of an ECMP hit
  assign bkt_re   = in_valid && (pick.status == STATUS_HIT) && pick.ecmp;
  assign bkt_addr = {route_group, in_token.bucket};

  always_ff @(posedge clk) begin
    if (rst) begin
      bucket_valid <= 1'b0;
      nh_valid     <= 1'b0;
      format_valid <= 1'b0;
    end else begin
      bucket_valid <= in_valid;
      nh_valid     <= bucket_valid;
      format_valid <= nh_valid;
    end
  end

  // Take the bucket's next hop
  always_ff @(posedge clk) begin
    bucket_stage <= pick;
    nh_stage     <= bucket_stage;
    if (bucket_stage.ecmp) begin
      nh_stage.nh_index <= bkt_rdata;
    end
    format_stage <= nh_stage;
  end

  // Read the next hop, the last table read of the lookup
  assign nh_re         = nh_valid && (nh_stage.status == STATUS_HIT);
  assign nh_addr       = nh_stage.nh_index;
  assign release_valid = nh_valid;
  assign release_epoch = nh_stage.epoch;

  // Format the result
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= format_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_result            <= '0;
    out_result.status     <= format_stage.status;
    out_result.ecmp       <= format_stage.ecmp;
    out_result.acl_hit    <= format_stage.acl_hit;
    out_result.tclass     <= format_stage.tclass;
    out_result.is_default <= format_stage.is_default;
    out_result.len        <= format_stage.len;
    out_result.nh_index   <= format_stage.nh_index;
    out_result.acl_rule   <= format_stage.acl_rule;
    out_result.group      <= format_stage.group;
    if (format_stage.status == STATUS_HIT) begin
      out_result.nh_data <= nh_rdata;
    end
  end

endmodule
