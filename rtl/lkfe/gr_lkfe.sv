// Key intake

module gr_lkfe
  import gr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         key0_tvalid,
    output logic                         key0_tready,
    input  logic             [KEY_W-1:0] key0_tdata,
    input  logic                         key1_tvalid,
    output logic                         key1_tready,
    input  logic             [KEY_W-1:0] key1_tdata,
           gr_csr_if.lkfe                csr,
           gr_epoch_if.lkfe              epoch,
           gr_credit_if.lkfe             credit,
           gr_lookup_if.src              out0,
           gr_lookup_if.src              out1,
           gr_acl_key_if.lkfe            acl_key
);

  localparam int unsigned CREDIT_W = $clog2(RESULT_QUEUE_DEPTH + 1);
  localparam int unsigned HASH_VRF_W = 16;
  localparam int unsigned HASH_FAMILY_W = 8;
  localparam int unsigned HASH_W = HASH_VRF_W + HASH_FAMILY_W + 2 * ADDR_W + 2 * KEY_PORT_W + 8;

  logic    [LANES-1:0] key_tvalid;
  logic    [LANES-1:0] key_tready;
  key_t    [LANES-1:0] key_tdata;
  logic    [LANES-1:0] token_valid;
  lookup_t [LANES-1:0] token;
  logic                accept_en;

  // Open the key ports once initialization is done
  always_ff @(posedge clk) begin
    if (rst) begin
      accept_en <= 1'b0;
    end else begin
      accept_en <= csr.init_done;
    end
  end

  assign key_tvalid  = {key1_tvalid, key0_tvalid};
  assign key_tdata   = {key_t'(key1_tdata), key_t'(key0_tdata)};
  assign key0_tready = key_tready[0];
  assign key1_tready = key_tready[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                skid_in_ready;
    logic                skid_valid;
    logic                admit;
    key_t                key;
    logic [  HASH_W-1:0] hash_data;
    logic [        31:0] crc;
    logic [        63:0] crc_twice;
    logic [BUCKET_W-1:0] bucket;
    logic [CREDIT_W-1:0] credits;

    // Gate ready in reset so that no beat is taken before the sweep ends
    assign key_tready[lane] = skid_in_ready && accept_en && !rst;

    gr_skid #(
        .WIDTH(KEY_W)
    ) u_skid (
        .clk      (clk),
        .rst      (rst),
        .in_valid (key_tvalid[lane] && key_tready[lane]),
        .in_ready (skid_in_ready),
        .in_data  (key_tdata[lane]),
        .out_valid(skid_valid),
        .out_ready(admit),
        .out_data (key)
    );

    assign admit = skid_valid && (credits != '0) && !rst;

    // Reserve a result queue slot per admitted key
    always_ff @(posedge clk) begin
      if (rst) begin
        credits <= CREDIT_W'(RESULT_QUEUE_DEPTH);
      end else begin
        credits <= credits - CREDIT_W'(admit) + CREDIT_W'(credit.credit[lane]);
      end
    end

    // Hash the flow fields
    assign hash_data = {
      HASH_VRF_W'(key.vrf),
      HASH_FAMILY_W'(key.family),
      key.dst,
      key.src,
      key.src_port,
      key.dst_port,
      key.protocol
    };

    gr_crc32 #(
        .DATA_W(HASH_W)
    ) u_crc (
        .seed(csr.hash_seed),
        .data(hash_data),
        .crc (crc)
    );

    // Rotate right, then keep the bucket bits
    assign crc_twice = {crc, crc};
    assign bucket    = BUCKET_W'(crc_twice >> csr.hash_rotate);

    // Build the token with a clear walk state
    always_comb begin
      token[lane]        = '0;
      token[lane].dst    = key.dst;
      token[lane].vrf    = key.vrf;
      token[lane].family = key.family;
      token[lane].prio   = key.prio;
      token[lane].bucket = bucket;
      token[lane].epoch  = epoch.epoch;
    end

    assign token_valid[lane] = admit;

    // Hand the key to the ACL classifier with its token
    assign acl_key.valid[lane] = admit;
    assign acl_key.key[lane]   = key;
  end

  assign epoch.admit = token_valid;
  assign out0.valid  = token_valid[0];
  assign out0.token  = token[0];
  assign out1.valid  = token_valid[1];
  assign out1.token  = token[1];

  // The tokens leave the skid buffers without a register, so no next token
  // is known. Level 0 presents its root read with the token itself.
  assign out0.ahead_valid     = 1'b0;
  assign out0.ahead_token     = '0;
  assign out0.ahead_node_en   = '0;
  assign out0.ahead_node_addr = '0;
  assign out1.ahead_valid     = 1'b0;
  assign out1.ahead_token     = '0;
  assign out1.ahead_node_en   = '0;
  assign out1.ahead_node_addr = '0;

endmodule
