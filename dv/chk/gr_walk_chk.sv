// Trie level stage checker

module gr_walk_chk
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       in_valid,
    input lookup_t                    in_token,
    input logic                       out_valid,
    input lookup_t                    out_token,
    input logic                       node_en,
    input logic    [     NODE_AW-1:0] node_addr,
    input node_t                      node_rdata,
    input logic                       root_valid,
    input logic                       run_en,
    input logic                       sparse_valid,
    input logic                       sparse_walk,
    input node_t                      sparse_node,
    input logic    [SPARSE_CNT_W-1:0] sparse_index
);

  localparam int unsigned HISTORY_W = $clog2(LEVEL_CYCLES + 1);
  localparam int unsigned RUN_READ_CYCLES = 3;

  logic    [      HISTORY_W-1:0] history;
  logic                          expect_lookup;
  logic                          expect_fetch;
  logic                          expect_expire;
  logic                          expect_last;
  logic    [   SPARSE_CNT_W-1:0] sparse_limit;

  logic    [   LEVEL_CYCLES-1:0] valid_delay;
  logic    [   LEVEL_CYCLES-1:0] expire_delay;
  lookup_t                       token_delay   [LEVEL_CYCLES];
  logic    [RUN_READ_CYCLES-1:0] node_en_delay;
  logic    [RUN_READ_CYCLES-1:0] fetch_delay;
  logic                          past_valid;
  lookup_t                       past_token;

  // Count cycles since reset, saturating at the stage depth
  always_ff @(posedge clk) begin
    if (rst) begin
      history <= '0;
    end else if (history != HISTORY_W'(LEVEL_CYCLES)) begin
      history <= history + 1'b1;
    end
  end

  // Decide what the stage must do with each token
  always_comb begin
    if (LEVEL == 0) begin
      expect_lookup = 1'b1;
      expect_expire = 1'b0;
    end else begin
      expect_lookup = !in_token.done && (LEVEL < family_levels(in_token.family));
      expect_expire = !in_token.done && (LEVEL >= family_levels(in_token.family));
    end
    expect_fetch = !node_is_sparse(node_rdata) && (LEVEL != 0 || root_valid);
    expect_last  = (LEVEL + 1 == family_levels(out_token.family));
    sparse_limit = sparse_last(sparse_node);
  end

  // Delay the input by the stage depth
  always_ff @(posedge clk) begin
    valid_delay    <= {valid_delay[LEVEL_CYCLES-2:0], in_valid};
    expire_delay   <= {expire_delay[LEVEL_CYCLES-2:0], expect_expire};
    token_delay[0] <= in_token;
    for (int stage = 1; stage < LEVEL_CYCLES; stage++) begin
      token_delay[stage] <= token_delay[stage-1];
    end
    node_en_delay <= {node_en_delay[RUN_READ_CYCLES-2:0], node_en};
    fetch_delay   <= {fetch_delay[RUN_READ_CYCLES-2:0], expect_fetch};
  end

  assign past_valid = valid_delay[LEVEL_CYCLES-1];
  assign past_token = token_delay[LEVEL_CYCLES-1];

  // Fixed delay
  a_out_delay :
  assert property (@(posedge clk) disable iff (rst)
      history == HISTORY_W'(LEVEL_CYCLES) |-> out_valid == past_valid);

  a_out_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst)
      history != HISTORY_W'(LEVEL_CYCLES) |-> !out_valid);

  // Node reads
  a_node_read :
  assert property (@(posedge clk) disable iff (rst) node_en == (in_valid && expect_lookup));

  a_node_addr_root :
  assert property (@(posedge clk) disable iff (rst)
      node_en && LEVEL == 0 |-> node_addr == NODE_AW'({in_token.family, in_token.vrf}));

  a_node_addr_child :
  assert property (@(posedge clk) disable iff (rst)
      node_en && LEVEL != 0 |-> node_addr == run_as_child(
      in_token.run
  ));

  // Run reads follow a node read of a dense, valid node
  a_run_read :
  assert property (@(posedge clk) disable iff (rst)
      history >= HISTORY_W'(RUN_READ_CYCLES)
      |-> run_en == (node_en_delay[RUN_READ_CYCLES-1] && fetch_delay[RUN_READ_CYCLES-2]));

  a_run_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst)
      history < HISTORY_W'(RUN_READ_CYCLES) |-> !run_en);

  // Sparse selection
  a_sparse_index :
  assert property (@(posedge clk) disable iff (rst) sparse_valid && sparse_walk && node_is_sparse(
      sparse_node
  ) |-> sparse_index <= sparse_limit);

  // Outgoing token
  a_out_fields :
  assert property (@(posedge clk) disable iff (rst)
      history == HISTORY_W'(LEVEL_CYCLES) && out_valid
      |-> out_token.dst == past_token.dst && out_token.vrf == past_token.vrf
      && out_token.family == past_token.family && out_token.prio == past_token.prio
      && out_token.bucket == past_token.bucket && out_token.epoch == past_token.epoch);

  a_out_default :
  assert property (@(posedge clk) disable iff (rst)
      history == HISTORY_W'(LEVEL_CYCLES) && out_valid && LEVEL != 0
      |-> out_token.dflt_valid == past_token.dflt_valid
      && out_token.dflt_target == past_token.dflt_target);

  a_out_early_hit :
  assert property (@(posedge clk) disable iff (rst)
      history == HISTORY_W'(LEVEL_CYCLES) && out_valid && LEVEL != 0 && past_token.done
      |-> out_token.done && out_token.run == past_token.run);

  a_out_expire :
  assert property (@(posedge clk) disable iff (rst)
      history == HISTORY_W'(LEVEL_CYCLES) && out_valid && expire_delay[LEVEL_CYCLES-1]
      |-> out_token.done && out_token.run == '0);

  a_out_child :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_token.done |-> out_token.run.child && !expect_last);

endmodule

bind gr_walk gr_walk_chk #(
    .LEVEL(LEVEL)
) u_walk_chk (
    .clk         (clk),
    .rst         (rst),
    .in_valid    (in.valid),
    .in_token    (in.token),
    .out_valid   (out.valid),
    .out_token   (out.token),
    .node_en     (rd.node_en),
    .node_addr   (rd.node_addr),
    .node_rdata  (rd.node_rdata),
    .root_valid  (rd.root_rdata.node_valid),
    .run_en      (rd.run_en),
    .sparse_valid(c2_valid),
    .sparse_walk (c2_walk),
    .sparse_node (c2_node),
    .sparse_index(c2_sparse_index)
);
