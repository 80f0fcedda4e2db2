// Command decoder

module gr_cmd_decode
  import gr_pkg::*;
(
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

  // Field widths on the wire
  localparam int unsigned WIRE_VRF_W = 10;
  localparam int unsigned WIRE_LEN_W = 8;
  localparam int unsigned WIRE_INDEX_W = 16;
  localparam int unsigned WIRE_GROUP_W = 12;
  localparam int unsigned WIRE_BUCKET_W = 7;

  typedef enum logic [2:0] {
    KIND_ROUTE,
    KIND_NH_WRITE,
    KIND_ECMP,
    KIND_BARRIER,
    KIND_UNSUPPORTED,
    KIND_UNKNOWN
  } kind_e;

  typedef enum logic [1:0] {
    ST_HEAD,
    ST_BODY,
    ST_DISCARD
  } state_e;

  state_e                     state;
  cmd_t                       head_cmd;
  logic                       head_route;
  logic                       head_field_error;

  logic   [              7:0] opcode_raw;
  kind_e                      kind;
  cmd_t                       beat0_cmd;
  logic                       field_error;
  logic                       emit;
  logic                       take;
  state_e                     state_next;

  logic   [   WIRE_VRF_W-1:0] wire_vrf;
  logic                       wire_family;
  logic   [   WIRE_LEN_W-1:0] wire_len;
  logic   [   WIRE_LEN_W-1:0] wire_max_len;
  logic                       wire_ecmp;
  logic   [ WIRE_INDEX_W-1:0] wire_index;
  logic   [   WIRE_LEN_W-1:0] wire_cover;
  logic   [ WIRE_GROUP_W-1:0] wire_group;
  logic   [WIRE_BUCKET_W-1:0] wire_bucket;
  logic   [ WIRE_INDEX_W-1:0] wire_bucket_nh;
  logic   [ WIRE_INDEX_W-1:0] wire_member;
  logic   [ WIRE_INDEX_W-1:0] wire_member_new;

  // Flag a wire field that does not fit its configured width. Only reduced
  // configurations can trip this, because the full widths match the wire.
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

  // Classify the opcode
  always_comb begin
    unique case (opcode_raw)
      OP_ROUTE_ADD, OP_ROUTE_DEL: kind = KIND_ROUTE;
      OP_NH_WRITE: kind = KIND_NH_WRITE;
      OP_ECMP_BUCKET, OP_ECMP_ADD, OP_ECMP_REMOVE, OP_ECMP_REPLACE: kind = KIND_ECMP;
      OP_BARRIER: kind = KIND_BARRIER;
      OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_COMMIT, OP_ACL_DISCARD, OP_CNT_READ:
      kind = KIND_UNSUPPORTED;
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
            || (wire_ecmp && too_wide(32'(wire_index), GROUP_W)) ||
            (!wire_ecmp && too_wide(32'(wire_index), NH_W)) || too_wide(32'(wire_vrf), VRF_W);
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
      default: begin
      end
    endcase
  end

  // Select the decoded command and its outcome
  always_comb begin
    emit = 1'b0;
    dec_cmd = beat0_cmd;
    dec_code = ERR_NONE;
    dec_route = 1'b0;
    dec_nhop = 1'b0;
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
          KIND_UNSUPPORTED: dec_code = ERR_UNSUPPORTED;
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

      default: begin
        state_next = beat_last ? ST_HEAD : ST_DISCARD;
      end
    endcase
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

  // Hold beat 0 of a two-beat command
  always_ff @(posedge clk) begin
    if (take && (state == ST_HEAD)) begin
      head_cmd <= beat0_cmd;
      head_route <= (kind == KIND_ROUTE);
      head_field_error <= field_error;
    end
  end

endmodule
