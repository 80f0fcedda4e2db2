// Command decoder

module gr_cmd_decode
  import gr_pkg::*;
#(
    parameter bit ACL_EN = 1'b0
) (
    input logic clk,
    input logic rst,

    // Beats from the input queue
    input  logic             beat_valid,
    output logic             beat_ready,
    input  logic [CMD_W-1:0] beat_data,
    input  logic             beat_last,

    // Decoded commands, one per frame
    output logic   dec_valid,
    input  logic   dec_ready,
    output cmd_t   dec_cmd,
    output error_e dec_code,
    output logic   dec_route,
    output logic   dec_nhop,
    output logic   dec_acl,
    output logic   dec_cnt,
    output logic   dec_barrier
);

  // Beat 0 field positions
  localparam int unsigned OPCODE_LSB = 0;
  localparam int unsigned TAG_LSB = 8;
  localparam int unsigned VRF_LSB = 32;
  localparam int unsigned FAMILY_BIT = 42;
  localparam int unsigned LEN_LSB = 43;
  localparam int unsigned ECMP_BIT = 51;
  localparam int unsigned INDEX_LSB = 52;
  localparam int unsigned COVER_LSB = 68;
  localparam int unsigned NH_INDEX_LSB = 32;
  localparam int unsigned GROUP_LSB = 32;
  localparam int unsigned BUCKET_LSB = 44;
  localparam int unsigned BUCKET_NH_LSB = 51;
  localparam int unsigned MEMBER_LSB = 44;
  localparam int unsigned MEMBER_NEW_LSB = 60;

  // ACL beat 0 field positions
  localparam int unsigned ACL_TABLE_LSB = 32;
  localparam int unsigned ACL_ID_LSB = 40;
  localparam int unsigned ACL_RANK_LSB = 56;
  localparam int unsigned ACL_ACTION_LSB = 72;
  localparam int unsigned ACL_ECMP_BIT = 74;
  localparam int unsigned ACL_INDEX_LSB = 75;
  localparam int unsigned ACL_TCLASS_LSB = 91;
  localparam int unsigned ACL_VRF_LSB = 96;
  localparam int unsigned ACL_FAMILY_BIT = 106;
  localparam int unsigned ACL_TUPLE_LSB = 40;

  // ACL rule beat 3 field positions
  localparam int unsigned RULE_SRC_LEN_LSB = 0;
  localparam int unsigned RULE_DST_LEN_LSB = 8;
  localparam int unsigned RULE_SPORT_LO_LSB = 16;
  localparam int unsigned RULE_SPORT_HI_LSB = 32;
  localparam int unsigned RULE_DPORT_LO_LSB = 48;
  localparam int unsigned RULE_DPORT_HI_LSB = 64;
  localparam int unsigned RULE_PROTOCOL_LSB = 80;
  localparam int unsigned RULE_PROTOCOL_ANY_BIT = 88;
  localparam int unsigned RULE_DSCP_LSB = 89;
  localparam int unsigned RULE_DSCP_ANY_BIT = 95;
  localparam int unsigned RULE_PRIO_LSB = 96;
  localparam int unsigned RULE_PRIO_ANY_BIT = 99;

  // ACL tuple field offsets within its 20 wire bits
  localparam int unsigned TUPLE_SRC_LEN_LSB = 0;
  localparam int unsigned TUPLE_DST_LEN_LSB = 8;
  localparam int unsigned TUPLE_FAMILY_BIT = 16;
  localparam int unsigned TUPLE_PROTOCOL_BIT = 17;
  localparam int unsigned TUPLE_SPORT_BIT = 18;
  localparam int unsigned TUPLE_DPORT_BIT = 19;

  // Field widths on the wire
  localparam int unsigned WIRE_VRF_W = 10;
  localparam int unsigned WIRE_LEN_W = 8;
  localparam int unsigned WIRE_INDEX_W = 16;
  localparam int unsigned WIRE_GROUP_W = 12;
  localparam int unsigned WIRE_BUCKET_W = 7;
  localparam int unsigned WIRE_TABLE_W = 5;
  localparam int unsigned WIRE_ID_W = 16;
  localparam int unsigned WIRE_RANK_W = 16;
  localparam int unsigned WIRE_PORT_W = 16;
  localparam int unsigned WIRE_TUPLE_W = 20;

  typedef enum logic [2:0] {
    KIND_ROUTE,
    KIND_NH_WRITE,
    KIND_ECMP,
    KIND_BARRIER,
    KIND_ACL_INSERT,
    KIND_ACL,
    KIND_CNT,
    KIND_UNKNOWN
  } kind_e;

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_BODY,
    ST_RULE_SRC,
    ST_RULE_DST,
    ST_RULE_LAST,
    ST_DISCARD
  } state_e;

  state_e                        state;
  cmd_t                          head_cmd;
  logic                          head_route;
  logic                          head_field_error;

  logic      [              7:0] opcode_raw;
  kind_e                         kind;
  cmd_t                          beat0_cmd;
  error_e                        discard_code;
  logic                          field_error;
  logic                          emit;
  logic                          take;
  state_e                        state_next;

  logic      [   WIRE_VRF_W-1:0] wire_vrf;
  logic                          wire_family;
  logic      [   WIRE_LEN_W-1:0] wire_len;
  logic      [   WIRE_LEN_W-1:0] wire_max_len;
  logic                          wire_ecmp;
  logic      [ WIRE_INDEX_W-1:0] wire_index;
  logic      [   WIRE_LEN_W-1:0] wire_cover;
  logic                          target_used;
  logic      [ WIRE_GROUP_W-1:0] wire_group;
  logic      [WIRE_BUCKET_W-1:0] wire_bucket;
  logic      [ WIRE_INDEX_W-1:0] wire_bucket_nh;
  logic      [ WIRE_INDEX_W-1:0] wire_member;
  logic      [ WIRE_INDEX_W-1:0] wire_member_new;

  logic      [ WIRE_TABLE_W-1:0] wire_table;
  logic      [    WIRE_ID_W-1:0] wire_rule_id;
  logic      [  WIRE_RANK_W-1:0] wire_rank;
  logic      [              1:0] wire_action;
  logic                          wire_rule_ecmp;
  logic      [ WIRE_INDEX_W-1:0] wire_rule_index;
  logic      [              2:0] wire_tclass;
  logic      [   WIRE_VRF_W-1:0] wire_rule_vrf;
  logic                          wire_rule_family;
  logic      [ WIRE_TUPLE_W-1:0] wire_tuple;
  logic      [   WIRE_LEN_W-1:0] wire_tuple_max_len;
  logic                          redirect;

  logic      [   WIRE_LEN_W-1:0] rule_src_len;
  logic      [   WIRE_LEN_W-1:0] rule_dst_len;
  logic      [   WIRE_LEN_W-1:0] rule_max_len;
  logic      [  WIRE_PORT_W-1:0] rule_sport_lo;
  logic      [  WIRE_PORT_W-1:0] rule_sport_hi;
  logic      [  WIRE_PORT_W-1:0] rule_dport_lo;
  logic      [  WIRE_PORT_W-1:0] rule_dport_hi;
  logic                          rule_field_error;
  acl_rule_t                     rule_last;

  // Flag a wire field that does not fit its configured width. Only reduced
  // configurations can trip this, because the full widths match the wire,
  // except for the rule identifier, whose top wire bit is always checked.
  function automatic logic too_wide(input logic [31:0] value, input int unsigned width);
    return (width < 32) && ((value >> width) != 0);
  endfunction

  // Unpack beat 0
  assign opcode_raw = beat_data[OPCODE_LSB+:8];
  assign wire_vrf = beat_data[VRF_LSB+:WIRE_VRF_W];
  assign wire_family = beat_data[FAMILY_BIT];
  assign wire_len = beat_data[LEN_LSB+:WIRE_LEN_W];
  assign wire_ecmp = beat_data[ECMP_BIT];
  assign wire_index = beat_data[INDEX_LSB+:WIRE_INDEX_W];
  assign wire_cover = beat_data[COVER_LSB+:WIRE_LEN_W];
  assign wire_group = beat_data[GROUP_LSB+:WIRE_GROUP_W];
  assign wire_bucket = beat_data[BUCKET_LSB+:WIRE_BUCKET_W];
  assign wire_bucket_nh = beat_data[BUCKET_NH_LSB+:WIRE_INDEX_W];
  assign wire_member = beat_data[MEMBER_LSB+:WIRE_INDEX_W];
  assign wire_member_new = beat_data[MEMBER_NEW_LSB+:WIRE_INDEX_W];
  assign wire_max_len = (wire_family == FAMILY_V6) ? WIRE_LEN_W'(ADDR_W) : WIRE_LEN_W'(V4_ADDR_W);

  // Ignore the target of a delete without a covering route
  assign target_used = (opcode_raw != OP_ROUTE_DEL) || (wire_cover != '0);

  // Unpack the ACL fields of beat 0
  assign wire_table = beat_data[ACL_TABLE_LSB+:WIRE_TABLE_W];
  assign wire_rule_id = beat_data[ACL_ID_LSB+:WIRE_ID_W];
  assign wire_rank = beat_data[ACL_RANK_LSB+:WIRE_RANK_W];
  assign wire_action = beat_data[ACL_ACTION_LSB+:2];
  assign wire_rule_ecmp = beat_data[ACL_ECMP_BIT];
  assign wire_rule_index = beat_data[ACL_INDEX_LSB+:WIRE_INDEX_W];
  assign wire_tclass = beat_data[ACL_TCLASS_LSB+:3];
  assign wire_rule_vrf = beat_data[ACL_VRF_LSB+:WIRE_VRF_W];
  assign wire_rule_family = beat_data[ACL_FAMILY_BIT];
  assign wire_tuple = beat_data[ACL_TUPLE_LSB+:WIRE_TUPLE_W];
  assign wire_tuple_max_len = wire_tuple[TUPLE_FAMILY_BIT] ? WIRE_LEN_W'(ADDR_W) :
      WIRE_LEN_W'(V4_ADDR_W);
  assign redirect = (acl_action_e'(wire_action) == ACT_REDIRECT);

  // Classify the opcode
  always_comb begin
    unique case (opcode_raw)
      OP_ROUTE_ADD, OP_ROUTE_DEL: kind = KIND_ROUTE;
      OP_NH_WRITE: kind = KIND_NH_WRITE;
      OP_ECMP_BUCKET, OP_ECMP_ADD, OP_ECMP_REMOVE, OP_ECMP_REPLACE: kind = KIND_ECMP;
      OP_BARRIER: kind = KIND_BARRIER;
      OP_ACL_INSERT: kind = KIND_ACL_INSERT;
      OP_ACL_DELETE, OP_ACL_COMMIT, OP_ACL_DISCARD, OP_ACL_TUPLE: kind = KIND_ACL;
      OP_CNT_READ: kind = KIND_CNT;
      default: kind = KIND_UNKNOWN;
    endcase
  end

  // Map beat 0 into the command and check its fields
  always_comb begin
    beat0_cmd = '0;
    beat0_cmd.opcode = opcode_e'(opcode_raw);
    beat0_cmd.tag = beat_data[TAG_LSB+:TAG_W];
    field_error = 1'b0;

    unique case (opcode_raw)
      OP_ROUTE_ADD, OP_ROUTE_DEL: begin
        beat0_cmd.vrf = VRF_W'(wire_vrf);
        beat0_cmd.family = wire_family;
        beat0_cmd.len = LEN_W'(wire_len);
        beat0_cmd.target.ecmp = wire_ecmp;
        beat0_cmd.target.index = NH_W'(wire_index);
        if (opcode_raw == OP_ROUTE_DEL) begin
          beat0_cmd.cover_len = LEN_W'(wire_cover);
        end
        field_error = (wire_len > wire_max_len)
            || ((opcode_raw == OP_ROUTE_DEL) && (wire_len != '0) && (wire_cover >= wire_len))
            || (target_used && wire_ecmp && too_wide(32'(wire_index), GROUP_W)) ||
            (target_used && !wire_ecmp && too_wide(32'(wire_index), NH_W)) ||
            too_wide(32'(wire_vrf), VRF_W);
      end
      OP_NH_WRITE: begin
        beat0_cmd.nh_index = NH_W'(beat_data[NH_INDEX_LSB+:WIRE_INDEX_W]);
        field_error = too_wide(32'(beat_data[NH_INDEX_LSB+:WIRE_INDEX_W]), NH_W);
      end
      OP_ECMP_BUCKET: begin
        beat0_cmd.group = GROUP_W'(wire_group);
        beat0_cmd.bucket = BUCKET_W'(wire_bucket);
        beat0_cmd.nh_index = NH_W'(wire_bucket_nh);
        field_error = too_wide(32'(wire_group), GROUP_W) || too_wide(32'(wire_bucket), BUCKET_W) ||
            too_wide(32'(wire_bucket_nh), NH_W);
      end
      OP_ECMP_ADD, OP_ECMP_REMOVE: begin
        beat0_cmd.group = GROUP_W'(wire_group);
        beat0_cmd.member = NH_W'(wire_member);
        field_error = too_wide(32'(wire_group), GROUP_W) || too_wide(32'(wire_member), NH_W);
      end
      OP_ECMP_REPLACE: begin
        beat0_cmd.group = GROUP_W'(wire_group);
        beat0_cmd.member = NH_W'(wire_member);
        beat0_cmd.member_new = NH_W'(wire_member_new);
        field_error = too_wide(32'(wire_group), GROUP_W) || too_wide(32'(wire_member), NH_W) ||
            too_wide(32'(wire_member_new), NH_W);
      end

      // Target and traffic class are kept only for the actions that use them
      OP_ACL_INSERT: begin
        beat0_cmd.acl_table = ACL_TABLE_W'(wire_table);
        beat0_cmd.acl_rule.id = RULE_ID_W'(wire_rule_id);
        beat0_cmd.acl_rule.rank = RULE_PRIO_W'(wire_rank);
        beat0_cmd.acl_rule.action = acl_action_e'(wire_action);
        if (redirect) begin
          beat0_cmd.acl_rule.target.ecmp  = wire_rule_ecmp;
          beat0_cmd.acl_rule.target.index = NH_W'(wire_rule_index);
        end
        if (acl_action_e'(wire_action) == ACT_REMARK) begin
          beat0_cmd.acl_rule.tclass = wire_tclass;
        end
        beat0_cmd.acl_rule.vrf = VRF_W'(wire_rule_vrf);
        beat0_cmd.acl_rule.family = wire_rule_family;
        field_error = too_wide(32'(wire_rule_id), RULE_ID_W) ||
            (redirect && wire_rule_ecmp && too_wide(32'(wire_rule_index), GROUP_W)) ||
            (redirect && !wire_rule_ecmp && too_wide(32'(wire_rule_index), NH_W)) ||
            too_wide(32'(wire_table), ACL_TABLE_W) || too_wide(32'(wire_rank), RULE_PRIO_W) ||
            too_wide(32'(wire_rule_vrf), VRF_W);
      end
      OP_ACL_DELETE, OP_CNT_READ: begin
        beat0_cmd.acl_rule.id = RULE_ID_W'(wire_rule_id);
        field_error = too_wide(32'(wire_rule_id), RULE_ID_W);
      end
      OP_ACL_TUPLE: begin
        beat0_cmd.acl_table = ACL_TABLE_W'(wire_table);
        beat0_cmd.acl_tuple.src_len = LEN_W'(wire_tuple[TUPLE_SRC_LEN_LSB+:WIRE_LEN_W]);
        beat0_cmd.acl_tuple.dst_len = LEN_W'(wire_tuple[TUPLE_DST_LEN_LSB+:WIRE_LEN_W]);
        beat0_cmd.acl_tuple.family = wire_tuple[TUPLE_FAMILY_BIT];
        beat0_cmd.acl_tuple.protocol_exact = wire_tuple[TUPLE_PROTOCOL_BIT];
        beat0_cmd.acl_tuple.sport_exact = wire_tuple[TUPLE_SPORT_BIT];
        beat0_cmd.acl_tuple.dport_exact = wire_tuple[TUPLE_DPORT_BIT];
        field_error = (wire_tuple[TUPLE_SRC_LEN_LSB+:WIRE_LEN_W] > wire_tuple_max_len)
            || (wire_tuple[TUPLE_DST_LEN_LSB+:WIRE_LEN_W] > wire_tuple_max_len)
            || too_wide(32'(wire_table), ACL_TABLE_W);
      end
      default: begin
      end
    endcase
  end

  // Unpack and check beat 3 of a rule insert
  assign rule_src_len = beat_data[RULE_SRC_LEN_LSB+:WIRE_LEN_W];
  assign rule_dst_len = beat_data[RULE_DST_LEN_LSB+:WIRE_LEN_W];
  assign rule_sport_lo = beat_data[RULE_SPORT_LO_LSB+:WIRE_PORT_W];
  assign rule_sport_hi = beat_data[RULE_SPORT_HI_LSB+:WIRE_PORT_W];
  assign rule_dport_lo = beat_data[RULE_DPORT_LO_LSB+:WIRE_PORT_W];
  assign rule_dport_hi = beat_data[RULE_DPORT_HI_LSB+:WIRE_PORT_W];
  assign rule_max_len = (head_cmd.acl_rule.family == FAMILY_V6) ? WIRE_LEN_W'(ADDR_W) :
      WIRE_LEN_W'(V4_ADDR_W);

  always_comb begin
    rule_last = head_cmd.acl_rule;
    rule_last.src_len = LEN_W'(rule_src_len);
    rule_last.dst_len = LEN_W'(rule_dst_len);
    rule_last.src = head_cmd.acl_rule.src & prefix_mask(rule_last.family, rule_last.src_len);
    rule_last.dst = head_cmd.acl_rule.dst & prefix_mask(rule_last.family, rule_last.dst_len);
    rule_last.sport_lo = KEY_PORT_W'(rule_sport_lo);
    rule_last.sport_hi = KEY_PORT_W'(rule_sport_hi);
    rule_last.dport_lo = KEY_PORT_W'(rule_dport_lo);
    rule_last.dport_hi = KEY_PORT_W'(rule_dport_hi);
    rule_last.protocol = beat_data[RULE_PROTOCOL_LSB+:8];
    rule_last.protocol_any = beat_data[RULE_PROTOCOL_ANY_BIT];
    rule_last.dscp = beat_data[RULE_DSCP_LSB+:6];
    rule_last.dscp_any = beat_data[RULE_DSCP_ANY_BIT];
    rule_last.prio = beat_data[RULE_PRIO_LSB+:3];
    rule_last.prio_any = beat_data[RULE_PRIO_ANY_BIT];
  end

  assign rule_field_error = (rule_src_len > rule_max_len) || (rule_dst_len > rule_max_len)
      || (rule_sport_lo > rule_sport_hi) || (rule_dport_lo > rule_dport_hi)
      || too_wide(
      32'(rule_sport_hi), KEY_PORT_W
  ) || too_wide(
      32'(rule_dport_hi), KEY_PORT_W
  );

  // Select the decoded command and its outcome
  always_comb begin
    emit = 1'b0;
    dec_cmd = beat0_cmd;
    dec_code = ERR_NONE;
    dec_route = 1'b0;
    dec_nhop = 1'b0;
    dec_acl = 1'b0;
    dec_cnt = 1'b0;
    dec_barrier = 1'b0;
    state_next = state;

    unique case (state)
      ST_HEAD: begin
        emit = 1'b1;
        state_next = beat_last ? ST_HEAD : ST_DISCARD;
        unique case (kind)
          KIND_ROUTE, KIND_NH_WRITE: begin
            if (beat_last) begin
              dec_code = ERR_BAD_FRAME;
            end else begin
              emit = 1'b0;
              state_next = ST_BODY;
            end
          end
          KIND_ECMP: begin
            if (!beat_last) begin
              dec_code = ERR_BAD_FRAME;
            end else if (field_error) begin
              dec_code = ERR_BAD_FIELD;
            end else begin
              dec_nhop = 1'b1;
            end
          end
          KIND_BARRIER: begin
            if (!beat_last) begin
              dec_code = ERR_BAD_FRAME;
            end else begin
              dec_barrier = 1'b1;
            end
          end
          KIND_ACL_INSERT: begin
            if (!ACL_EN) begin
              dec_code = ERR_UNSUPPORTED;
            end else if (beat_last) begin
              dec_code = ERR_BAD_FRAME;
            end else begin
              emit = 1'b0;
              state_next = ST_RULE_SRC;
            end
          end
          KIND_ACL, KIND_CNT: begin
            if (!ACL_EN) begin
              dec_code = ERR_UNSUPPORTED;
            end else if (!beat_last) begin
              dec_code = ERR_BAD_FRAME;
            end else if (field_error) begin
              dec_code = ERR_BAD_FIELD;
            end else begin
              dec_acl = (kind == KIND_ACL);
              dec_cnt = (kind == KIND_CNT);
            end
          end
          default: dec_code = ERR_BAD_OPCODE;
        endcase
      end

      ST_BODY: begin
        emit = 1'b1;
        dec_cmd = head_cmd;
        state_next = beat_last ? ST_HEAD : ST_DISCARD;
        if (head_route) begin
          dec_cmd.prefix = beat_data[ADDR_W-1:0] & prefix_mask(head_cmd.family, head_cmd.len);
        end else begin
          dec_cmd.nh_data = beat_data[NH_DATA_W-1:0];
        end
        if (!beat_last) begin
          dec_code = ERR_BAD_FRAME;
        end else if (head_field_error) begin
          dec_code = ERR_BAD_FIELD;
        end else begin
          dec_route = head_route;
          dec_nhop  = !head_route;
        end
      end

      // Hold the prefixes of a rule insert, or end a short frame
      ST_RULE_SRC, ST_RULE_DST: begin
        dec_cmd = head_cmd;
        if (beat_last) begin
          emit = 1'b1;
          dec_code = ERR_BAD_FRAME;
          state_next = ST_HEAD;
        end else begin
          state_next = (state == ST_RULE_SRC) ? ST_RULE_DST : ST_RULE_LAST;
        end
      end

      ST_RULE_LAST: begin
        emit = 1'b1;
        dec_cmd = head_cmd;
        dec_cmd.acl_rule = rule_last;
        state_next = beat_last ? ST_HEAD : ST_DISCARD;
        if (!beat_last) begin
          dec_code = ERR_BAD_FRAME;
        end else if (head_field_error || rule_field_error) begin
          dec_code = ERR_BAD_FIELD;
        end else begin
          dec_acl = 1'b1;
        end
      end

      // Complete a long frame's error at its last beat
      default: begin
        dec_cmd = head_cmd;
        dec_code = discard_code;
        emit = beat_last;
        state_next = beat_last ? ST_HEAD : ST_DISCARD;
      end
    endcase

    // Hold an error found before the last beat until that beat
    // A completion never leaves while its command still has beats to come.
    if ((state != ST_DISCARD) && emit && !beat_last) begin
      emit = 1'b0;
    end
  end

  assign dec_valid = beat_valid && emit;
  assign beat_ready = !emit || dec_ready;
  assign take = beat_valid && beat_ready;

  // Frame state
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_HEAD;
    end else if (take) begin
      state <= state_next;
    end
  end

  // Keep the error of a frame that is being discarded
  always_ff @(posedge clk) begin
    if (take && (state != ST_DISCARD)) begin
      discard_code <= dec_code;
    end
  end

  // Hold beat 0 of a multi-beat command, then the prefixes of a rule insert
  always_ff @(posedge clk) begin
    if (take) begin
      unique case (state)
        ST_HEAD: begin
          head_cmd <= beat0_cmd;
          head_route <= (kind == KIND_ROUTE);
          head_field_error <= field_error;
        end
        ST_RULE_SRC: head_cmd.acl_rule.src <= beat_data[ADDR_W-1:0];
        ST_RULE_DST: head_cmd.acl_rule.dst <= beat_data[ADDR_W-1:0];
        default: begin
        end
      endcase
    end
  end

endmodule
