// ACL bucket hash of one table

module gr_acl_hash
  import gr_pkg::*;
  import gr_acl_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                                                clk,
    input  acl_tuple_t                                          tuple,
    // Family, DSCP and priority are not hashed
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_match_key_t                                      key,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [COPIES-1:0][1:0][ACL_BUCKET_AW-1:0] bucket
);

  logic [ACL_HASH_W-1:0] hash_data;
  logic [          31:0] crc;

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

  // Register the hash once per read copy and scale each half to a bucket index
  // The index is not registered here. The input stage registers of the
  // bucket tables take it, and a flop array decodes it in the same cycle.
  // Each copy reaches the tile groups of one cluster of both ways.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *) logic [31:0] crc_q;

    (* keep *) always_ff @(posedge clk) begin
      crc_q <= crc;
    end

    assign bucket[copy][0] = acl_bucket(crc_q, 1'b0);
    assign bucket[copy][1] = acl_bucket(crc_q, 1'b1);
  end

endmodule
