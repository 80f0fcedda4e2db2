// ACL bucket hash of one table

module gr_acl_hash
  import gr_pkg::*;
  import gr_acl_pkg::*;
(
    input  logic                                    clk,
    input  acl_tuple_t                              tuple,
    // Family, DSCP and priority are not hashed
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_match_key_t                          key,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [1:0][ACL_BUCKET_AW-1:0] bucket
);

  logic [ACL_HASH_W-1:0] hash_data;
  logic [          31:0] crc;
  logic [          31:0] crc_q;

  // Mask and fold the key to the tuple
  always_ff @(posedge clk) begin
    hash_data <=
        acl_hash_input(tuple, key.vrf, key.src, key.dst, key.protocol, key.src_port, key.dst_port);
  end

  gr_crc32 #(
      .DATA_W(ACL_HASH_W)
  ) u_crc (
      .seed(ACL_HASH_SEED),
      .data(hash_data),
      .crc (crc)
  );

  always_ff @(posedge clk) begin
    crc_q <= crc;
  end

  // Scale each half to a bucket index
  // The index is not registered here. The input stage registers of the
  // bucket tables take it, and a flop array decodes it in the same cycle.
  assign bucket[0] = acl_bucket(crc_q, 1'b0);
  assign bucket[1] = acl_bucket(crc_q, 1'b1);

endmodule
