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
    input logic                       in_ahead_valid,
    input lookup_t                    in_ahead_token,
    input logic                       out_valid,
    input lookup_t                    out_token,
    input logic                       out_ahead_valid,
    input lookup_t                    out_ahead_token,
    input logic    [NODE_READ_COPIES-1:0]              node_copy_en,
    input logic    [NODE_READ_COPIES-1:0][NODE_AW-1:0] node_copy_addr,
    input node_t                      node_rdata,
    input logic                       root_valid,
    input logic    [ RUN_READ_COPIES-1:0]              run_copy_en,
    input logic    [ RUN_READ_COPIES-1:0][ RUN_AW-1:0] run_copy_addr,
    input logic                       sparse_valid,
    input logic                       sparse_walk,
    input node_t                      sparse_node,
    input logic    [SPARSE_CNT_W-1:0] sparse_index
);

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int unsigned CYCLES = level_cycles(LEVEL);
  localparam int unsigned HISTORY_W = $clog2(CYCLES + 1);
  // Cycles from the node read to the run read, and from the node data to the run read
  localparam int unsigned RUN_READ_CYCLES = part_cycle(LEVEL) + 1 + node_lead(LEVEL);
  localparam int unsigned FETCH_CYCLES = RUN_READ_CYCLES - NODE_RD_LAT[LEVEL];
  localparam int unsigned NODE_COPIES = node_read_copies(LEVEL);
  localparam int unsigned RUN_COPIES = run_read_copies(LEVEL);

  logic    [      HISTORY_W-1:0] history;
  logic                          expect_read;
  logic    [        NODE_AW-1:0] expect_addr;
  logic                          expect_fetch;
  logic                          expect_expire;
  logic                          expect_last;
  logic    [   SPARSE_CNT_W-1:0] sparse_limit;

  logic    [   CYCLES-1:0] valid_delay;
  logic    [   CYCLES-1:0] expire_delay;
  lookup_t                       token_delay   [CYCLES];
  logic    [RUN_READ_CYCLES-1:0] node_en_delay;
  logic    [RUN_READ_CYCLES-1:0] fetch_delay;
  logic                          past_valid;
  lookup_t                       past_token;
  logic                          node_en;
  logic    [        NODE_AW-1:0] node_addr;
  logic                          run_en;
  logic                          node_copies_equal;
  logic                          run_copies_equal;

  // Compare every copy of a read with the first
  // Copies beyond the level's count must stay at zero.
  assign node_en   = node_copy_en[0];
  assign node_addr = node_copy_addr[0];
  assign run_en    = run_copy_en[0];

  always_comb begin
    node_copies_equal = 1'b1;
    for (int copy = 1; copy < NODE_READ_COPIES; copy++) begin
      if (copy < NODE_COPIES) begin
        node_copies_equal &= (node_copy_en[copy] == node_en) && (node_copy_addr[copy] == node_addr);
      end else begin
        node_copies_equal &= !node_copy_en[copy] && (node_copy_addr[copy] == '0);
      end
    end
    run_copies_equal = 1'b1;
    for (int copy = 1; copy < RUN_READ_COPIES; copy++) begin
      if (copy < RUN_COPIES) begin
        run_copies_equal &= (run_copy_en[copy] == run_en) && (run_copy_addr[copy] == run_copy_addr[0]);
      end else begin
        run_copies_equal &= !run_copy_en[copy] && (run_copy_addr[copy] == '0);
      end
    end
  end

  // Count cycles since reset, saturating at the stage depth
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      history <= '0;
    end else if (history != HISTORY_W'(CYCLES)) begin
      history <= history + 1'b1;
    end
  end

  // Decide what the stage must do with each token
  always_comb begin
    if (LEVEL == 0) begin
      expect_expire = 1'b0;
      expect_read   = in_valid;
      expect_addr   = NODE_AW'({in_token.family, in_token.vrf});
    end else begin
      expect_expire = !in_token.done && (LEVEL >= family_levels(in_token.family));
      expect_read   = in_ahead_valid && !in_ahead_token.done &&
          (LEVEL < family_levels(in_ahead_token.family));
      expect_addr   = run_as_child(in_ahead_token.run);
    end
    expect_fetch = !node_is_sparse(node_rdata) && (LEVEL != 0 || root_valid);
    expect_last  = (LEVEL + 1 == family_levels(out_token.family));
    sparse_limit = sparse_last(sparse_node);
  end

  // Delay the input by the stage depth
  always_ff @(posedge clk) begin
    valid_delay    <= {valid_delay[CYCLES-2:0], in_valid};
    expire_delay   <= {expire_delay[CYCLES-2:0], expect_expire};
    token_delay[0] <= in_token;
    for (int stage = 1; stage < CYCLES; stage++) begin
      token_delay[stage] <= token_delay[stage-1];
    end
    node_en_delay <= {node_en_delay[RUN_READ_CYCLES-2:0], node_en};
    fetch_delay   <= {fetch_delay[RUN_READ_CYCLES-2:0], expect_fetch};
  end

  assign past_valid = valid_delay[CYCLES-1];
  assign past_token = token_delay[CYCLES-1];

  // Fixed delay
  a_out_delay :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history == HISTORY_W'(CYCLES) |-> out_valid == past_valid);

  a_out_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history != HISTORY_W'(CYCLES) |-> !out_valid);

  // Next token, one cycle ahead on both sides
  a_out_ahead_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history != '0 |-> out_valid == $past(out_ahead_valid));

  a_out_ahead_token :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history != '0 && out_valid |-> out_token == $past(out_ahead_token));

  a_in_ahead_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history != '0 && LEVEL != 0 |-> in_valid == $past(in_ahead_valid));

  a_in_ahead_token :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history != '0 && LEVEL != 0 && in_valid |-> in_token == $past(in_ahead_token));

  // Node reads, presented one cycle early below level 0
  a_node_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_en == expect_read);

  a_node_addr :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_en |-> node_addr == expect_addr);

  // Read copies
  a_node_copies :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_copies_equal);

  a_run_copies :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_copies_equal);

  // Run reads follow a node read of a dense, valid node
  a_run_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history >= HISTORY_W'(RUN_READ_CYCLES)
      |-> run_en == (node_en_delay[RUN_READ_CYCLES-1] && fetch_delay[FETCH_CYCLES-1]));

  a_run_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history < HISTORY_W'(RUN_READ_CYCLES) |-> !run_en);

  // Sparse selection
  a_sparse_index :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) sparse_valid && sparse_walk && node_is_sparse(
      sparse_node
  ) |-> sparse_index <= sparse_limit);

  // Outgoing token
  a_out_fields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history == HISTORY_W'(CYCLES) && out_valid
      |-> out_token.dst == past_token.dst && out_token.vrf == past_token.vrf
      && out_token.family == past_token.family && out_token.prio == past_token.prio
      && out_token.bucket == past_token.bucket && out_token.epoch == past_token.epoch);

  a_out_default :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history == HISTORY_W'(CYCLES) && out_valid && LEVEL != 0
      |-> out_token.dflt_valid == past_token.dflt_valid
      && out_token.dflt_target == past_token.dflt_target);

  a_out_early_hit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history == HISTORY_W'(CYCLES) && out_valid && LEVEL != 0 && past_token.done
      |-> out_token.done && out_token.run == past_token.run);

  a_out_expire :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      history == HISTORY_W'(CYCLES) && out_valid && expire_delay[CYCLES-1]
      |-> out_token.done && out_token.run == '0);

  a_out_child :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      out_valid && !out_token.done |-> out_token.run.child && !expect_last);

endmodule

bind gr_walk gr_walk_chk #(
    .LEVEL(LEVEL)
) u_walk_chk (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (in.valid),
    .in_token       (in.token),
    .in_ahead_valid (in.ahead_valid),
    .in_ahead_token (in.ahead_token),
    .out_valid      (out.valid),
    .out_token      (out.token),
    .out_ahead_valid(out.ahead_valid),
    .out_ahead_token(out.ahead_token),
    .node_copy_en   (rd.node_en),
    .node_copy_addr (rd.node_addr),
    .node_rdata     (rd.node_rdata),
    .root_valid     (rd.root_rdata.node_valid),
    .run_copy_en    (rd.run_en),
    .run_copy_addr  (rd.run_addr),
    .sparse_valid   (c2_valid),
    .sparse_walk    (c2_walk),
    .sparse_node    (c2_node),
    .sparse_index   (c2_sparse_index)
);
