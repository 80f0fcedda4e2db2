// Key intake with flat ports

module gr_lkfe_syn
  import gr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          key0_tvalid,
    output logic                          key0_tready,
    input  logic [             KEY_W-1:0] key0_tdata,
    input  logic                          key1_tvalid,
    output logic                          key1_tready,
    input  logic [             KEY_W-1:0] key1_tdata,
    input  logic                          init_done,
    input  logic [                  31:0] hash_seed,
    input  logic [                   4:0] hash_rotate,
    input  logic [           EPOCH_W-1:0] epoch,
    output logic [             LANES-1:0] admit,
    input  logic [             LANES-1:0] credit,
    output logic                          out0_valid,
    output lookup_t                       out0_token,
    output logic                          out1_valid,
    output lookup_t                       out1_token,
    output logic [             LANES-1:0] acl_valid,
    output key_t  [             LANES-1:0] acl_key
);

  gr_csr_if csr_bus ();
  gr_epoch_if epoch_bus ();
  gr_credit_if credit_bus ();
  gr_lookup_if out0 ();
  gr_lookup_if out1 ();
  gr_acl_key_if acl_bus ();

  assign csr_bus.init_done = init_done;
  assign csr_bus.hash_seed = hash_seed;
  assign csr_bus.hash_rotate = hash_rotate;
  assign epoch_bus.epoch = epoch;
  assign admit = epoch_bus.admit;
  assign credit_bus.credit = credit;
  assign out0_valid = out0.valid;
  assign out0_token = out0.token;
  assign out1_valid = out1.valid;
  assign out1_token = out1.token;
  assign acl_valid = acl_bus.valid;
  assign acl_key = acl_bus.key;

  gr_lkfe u_lkfe (
      .clk        (clk),
      .rst        (rst),
      .key0_tvalid(key0_tvalid),
      .key0_tready(key0_tready),
      .key0_tdata (key0_tdata),
      .key1_tvalid(key1_tvalid),
      .key1_tready(key1_tready),
      .key1_tdata (key1_tdata),
      .csr        (csr_bus.lkfe),
      .epoch      (epoch_bus.lkfe),
      .credit     (credit_bus.lkfe),
      .out0       (out0.src),
      .out1       (out1.src),
      .acl_key    (acl_bus.lkfe)
  );

endmodule
