// ACL rule hash pipeline

module gr_aclupd_hash
  import gr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           start,
    input  acl_tuple_t                     tuple,
    input  logic       [        VRF_W-1:0] vrf,
    input  logic       [       ADDR_W-1:0] src,
    input  logic       [       ADDR_W-1:0] dst,
    input  logic       [              7:0] protocol,
    input  logic       [   KEY_PORT_W-1:0] sport,
    input  logic       [   KEY_PORT_W-1:0] dport,
    output logic                           done,
    output logic       [ACL_BUCKET_AW-1:0] bucket0,
    output logic       [ACL_BUCKET_AW-1:0] bucket1
);

  logic       [           3:0] valid;
  acl_tuple_t                  tuple_q;
  logic       [     VRF_W-1:0] vrf_q;
  logic       [    ADDR_W-1:0] src_q;
  logic       [    ADDR_W-1:0] dst_q;
  logic       [           7:0] protocol_q;
  logic       [KEY_PORT_W-1:0] sport_q;
  logic       [KEY_PORT_W-1:0] dport_q;
  logic       [ACL_HASH_W-1:0] hash_input_q;
  logic       [          31:0] crc;
  logic       [          31:0] crc_q;

  // Track the stages in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
    end else begin
      valid <= {valid[2:0], start};
    end
  end

  assign done = valid[3];

  // Capture the hashed fields
  always_ff @(posedge clk) begin
    if (start) begin
      tuple_q <= tuple;
      vrf_q <= vrf;
      src_q <= src;
      dst_q <= dst;
      protocol_q <= protocol;
      sport_q <= sport;
      dport_q <= dport;
    end
  end

  // Mask and fold under the tuple
  always_ff @(posedge clk) begin
    hash_input_q <= acl_hash_input(tuple_q, vrf_q, src_q, dst_q, protocol_q, sport_q, dport_q);
  end

  gr_crc32 #(
      .DATA_W(ACL_HASH_W)
  ) u_crc (
      .seed(ACL_HASH_SEED),
      .data(hash_input_q),
      .crc (crc)
  );

  always_ff @(posedge clk) begin
    crc_q <= crc;
  end

  // Scale each half to a bucket index
  always_ff @(posedge clk) begin
    bucket0 <= acl_bucket(crc_q, 1'b0);
    bucket1 <= acl_bucket(crc_q, 1'b1);
  end

endmodule
