// Lookup and publish overlap proof

module gr_overlap_harness
  import gr_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic             clk,
    input logic             rst,
    input logic [     31:0] hash_seed,
    input logic [      4:0] hash_rotate,
    input logic [LANES-1:0] key_tvalid,
    input key_t [LANES-1:0] key_tdata,
    input logic [LANES-1:0] res_tready,
    input logic             add_route,
    input logic             publish_pick,
    input logic             rewrite_pick,
    input logic             root_rewrite_pick,
    input logic             watch_pick
);

  // Table: the VRF default to next hop 1, and 1100/4 to next hop 3 and
  // 110/3 to next hop 0 in the level-1 node under root entry 11. The update
  // adds or deletes 1/1 to next hop 2. Root entry 10 changes by one publish
  // of the root word, which turns dense when 1/1 is present. Under entry 11
  // the leaf pushed down from 1/1 is the last of three runs and sits alone
  // in a one-word tail block. It is rewritten in place by one run write, in
  // either order with the publish and at any cycle. The leaf of 1/1 in the
  // dense root's head block (run address 1 of level 0) is likewise written
  // in place by one run write, empty without 1/1.
  localparam int unsigned CHILD = 1;
  localparam logic [NODE_AW-1:0] ROOT_ADDR = NODE_AW'({FAMILY_V6, VRF_W'(0)});
  localparam logic [RUN_AW-1:0] CHILD_TAIL = RUN_AW'(3);
  localparam logic [RUN_AW-1:0] ROOT_SHORT = RUN_AW'(1);
  localparam int unsigned ROOT_RUN_LAT = RUN_RD_LAT[0];
  localparam logic [NH_W-1:0] DEFAULT_HOP = NH_W'(1);
  localparam logic [NH_W-1:0] SHORT_HOP = NH_W'(2);
  localparam logic [NH_W-1:0] LONG_HOP = NH_W'(3);
  localparam logic [NH_W-1:0] MID_HOP = NH_W'(0);
  localparam int unsigned COUNT_W = 9;

  typedef struct packed {
    status_e          status;
    logic             is_default;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  nh_index;
  } answer_t;

  logic                                      started = 1'b0;
  logic      [    LANES-1:0]                 key_tready;
  logic      [    LANES-1:0]                 res_tvalid;
  result_t   [    LANES-1:0]                 res_tdata;
  logic      [  EPOCH_W-1:0]                 epoch;

  logic      [   LEVELS-1:0]                 pool_node_en;
  logic      [   LEVELS-1:0]                 pool_node_we;
  logic      [   LEVELS-1:0][   NODE_AW-1:0] pool_node_addr;
  node_t     [   LEVELS-1:0]                 pool_node_wdata;
  root_ext_t [   LEVELS-1:0]                 pool_root_wdata;
  logic      [   LEVELS-1:0]                 pool_run_en;
  logic      [   LEVELS-1:0]                 pool_run_we;
  logic      [   LEVELS-1:0][RUN_ROW_AW-1:0] pool_run_row;
  logic      [   LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wmask;
  run_t      [   LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wdata;

  node_t                                     root_without;
  node_t                                     root_with;
  node_t                                     child_node;
  run_t                                      pushed_without;
  run_t                                      pushed_with;
  run_t      [RUN_BANKS-1:0]                 root_row0;
  run_t      [RUN_BANKS-1:0]                 root_row1;
  run_t      [RUN_BANKS-1:0]                 child_row0;
  run_t      [RUN_BANKS-1:0]                 child_tail_row;
  root_ext_t                                 root_ext;
  logic                                      add_route_q;
  logic                                      setup;
  logic                                      setup_row_q;
  logic                                      setup_done_q;
  logic                                      publish;
  logic                                      published_q;
  logic                                      rewrite;
  logic                                      rewritten_q;
  logic                                      root_rewrite;
  logic                                      root_rewritten_q;
  run_t                                      root_short;
  logic                                      root_rewrite_q;
  logic                                      window_read;
  logic      [ROOT_RUN_LAT-1:0]              window_q;
  logic                                      lane_run_en;
  logic      [   RUN_AW-1:0]                 lane_run_addr;
  run_t                                      lane_run_rdata;

  logic                                      key_fire;
  logic                                      res_fire;
  logic                                      watch_start;
  logic                                      watch_taken_q;
  logic                                      watch_pending_q;
  logic                                      watched_late_q;
  logic      [   ADDR_W-1:0]                 watched_dst_q;
  logic      [  COUNT_W-1:0]                 outstanding_q;
  logic      [  COUNT_W-1:0]                 ahead_q;
  answer_t                                   seen;
  answer_t                                   answer_old;
  answer_t                                   answer_new;

  function automatic node_t sparse_node(input run_t first, input logic [STRIDE-1:0] second_start,
                                        input run_t second);
    node_t node;
    node = '0;
    node[NODE_FMT_BIT] = NODE_SPARSE;
    node[SPARSE_RUN_LSB+:RUN_W] = first;
    node[SPARSE_RUN_LSB+RUN_W+:RUN_W] = second;
    node[SPARSE_START_LSB+:STRIDE] = second_start;
    node[SPARSE_LAST_LSB+:SPARSE_CNT_W] = SPARSE_CNT_W'(1);
    return node;
  endfunction

  function automatic answer_t longest_match(input logic [ADDR_W-1:0] dst, input logic with_short);
    answer_t answer;
    answer = '{status: STATUS_HIT, is_default: 1'b1, len: '0, nh_index: DEFAULT_HOP};
    if (with_short && dst[ADDR_W-1]) begin
      answer = '{status: STATUS_HIT, is_default: 1'b0, len: LEN_W'(1), nh_index: SHORT_HOP};
    end
    if (dst[ADDR_W-1-:3] == 3'b110) begin
      answer = '{status: STATUS_HIT, is_default: 1'b0, len: LEN_W'(3), nh_index: MID_HOP};
    end
    if (dst == 4'b1100) begin
      answer = '{status: STATUS_HIT, is_default: 1'b0, len: LEN_W'(4), nh_index: LONG_HOP};
    end
    return answer;
  endfunction

  gr_lookup_path #(
      .PROBE_LANE(LANE)
  ) u_path (
      .clk               (clk),
      .rst               (rst),
      .init_done         (setup_done_q),
      .hash_seed         (hash_seed),
      .hash_rotate       (hash_rotate),
      .key_tvalid        (key_tvalid),
      .key_tready        (key_tready),
      .key_tdata         (key_tdata),
      .res_tvalid        (res_tvalid),
      .res_tready        (res_tready),
      .res_tdata         (res_tdata),
      .epoch_advance     (1'b0),
      .epoch             (epoch),
      .pool_node_en      (pool_node_en),
      .pool_node_we      (pool_node_we),
      .pool_node_addr    (pool_node_addr),
      .pool_node_wdata   (pool_node_wdata),
      .pool_root_wdata   (pool_root_wdata),
      .pool_run_en       (pool_run_en),
      .pool_run_we       (pool_run_we),
      .pool_run_row      (pool_run_row),
      .pool_run_wmask    (pool_run_wmask),
      .pool_run_wdata    (pool_run_wdata),
      .nhop_cmd_valid    (1'b0),
      .nhop_cmd_ready    (),
      .nhop_cmd_data     ('0),
      .nhop_cpl_valid    (),
      .nhop_cpl_ready    (1'b1),
      .probe_stage_valid (),
      .probe_stage_bit   (),
      .probe_main_valid  (),
      .probe_skid_valid  (),
      .probe_main_bit    (),
      .probe_skid_bit    (),
      .probe_credits     (),
      .probe_admit       (),
      .probe_enqueue     (),
      .probe_ram_write   (),
      .probe_occupancy   (),
      .probe_ram_count   (),
      .probe_head_count  (),
      .probe_read_pending(),
      .probe_read_ptr    (),
      .probe_write_ptr   (),
      .probe_head_data   (),
      .probe_ram_rdata   (),
      .probe_ram_addr    ('0),
      .probe_ram_word    (),
      .probe_tag_valid   (),
      .probe_tag         (),
      .probe_inflight    ()
  );

  // Start in reset, then run without one
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  // Encode the root without and with 1/1, and the covered node
  // The dense root keeps its three runs in a head block of two words at run
  // address 0 and a tail block of one word at run address 2. The covered
  // node puts its one-word tail at address 3 (bank 1), although its run
  // index 2 would be in bank 0 of a head block.
  assign root_without = sparse_node(run_leaf('0, '0), 2'd3, run_child(NODE_AW'(CHILD)));
  always_comb begin
    root_with = '0;
    root_with[NODE_FMT_BIT] = NODE_DENSE;
    root_with[DENSE_BITMAP_LSB+:FANOUT] = FANOUT'(4'b1101);
    root_with[DENSE_ORDER_LSB+:ORDER_W] = ORDER_W'(1);
    root_with[DENSE_TAIL_LSB+:RUN_AW] = RUN_AW'(2);
  end
  assign root_row0 = {root_short, run_leaf('0, '0)};
  assign root_row1 = {run_leaf('0, '0), run_child(NODE_AW'(CHILD))};

  always_comb begin
    child_node = '0;
    child_node[NODE_FMT_BIT] = NODE_DENSE;
    child_node[DENSE_BITMAP_LSB+:FANOUT] = FANOUT'(4'b0111);
    child_node[DENSE_ORDER_LSB+:ORDER_W] = ORDER_W'(1);
    child_node[DENSE_TAIL_LSB+:RUN_AW] = CHILD_TAIL;
  end

  assign child_row0 = {
    run_leaf(LEN_W'(3), '{ecmp: 1'b0, index: MID_HOP}),
    run_leaf(LEN_W'(4), '{ecmp: 1'b0, index: LONG_HOP})
  };
  assign pushed_without = run_leaf('0, '0);
  assign pushed_with = run_leaf(LEN_W'(1), '{ecmp: 1'b0, index: SHORT_HOP});
  assign root_ext = '{
          node_valid: 1'b1,
          dflt_valid: 1'b1,
          dflt_target: '{ecmp: 1'b0, index: DEFAULT_HOP}
      };

  // Pick the direction once
  always_ff @(posedge clk) begin
    add_route_q <= add_route;
  end

  always_comb begin
    if (started) begin
      assume (add_route == add_route_q);
    end
  end

  // Install the table once the root sweep is over, then write each change once
  assign setup   = !rst && !setup_done_q && !setup_row_q && u_path.g_level[0].u_pool.init_done;
  assign publish = !rst && setup_done_q && !published_q && publish_pick;
  assign rewrite = !rst && setup_done_q && !rewritten_q && rewrite_pick;
  assign root_rewrite = !rst && setup_done_q && !root_rewritten_q && root_rewrite_pick;

  always_ff @(posedge clk) begin
    if (rst) begin
      setup_row_q  <= 1'b0;
      setup_done_q <= 1'b0;
      published_q  <= 1'b0;
      rewritten_q  <= 1'b0;
      root_rewritten_q <= 1'b0;
    end else begin
      setup_row_q <= setup;
      if (setup_row_q) begin
        setup_done_q <= 1'b1;
      end
      if (publish) begin
        published_q <= 1'b1;
      end
      if (rewrite) begin
        rewritten_q <= 1'b1;
      end
      if (root_rewrite) begin
        root_rewritten_q <= 1'b1;
      end
    end
  end

  always_comb begin
    pool_node_en    = '0;
    pool_node_we    = '0;
    pool_node_addr  = '0;
    pool_node_wdata = '0;
    pool_root_wdata = '0;
    pool_run_en     = '0;
    pool_run_we     = '0;
    pool_run_row    = '0;
    pool_run_wmask  = '0;
    pool_run_wdata  = '0;
    if (setup || publish) begin
      pool_node_en[0]    = 1'b1;
      pool_node_we[0]    = 1'b1;
      pool_node_addr[0]  = ROOT_ADDR;
      pool_root_wdata[0] = root_ext;
      pool_node_wdata[0] = (add_route_q == publish) ? root_with : root_without;
    end
    if (setup) begin
      pool_node_en[1]    = 1'b1;
      pool_node_we[1]    = 1'b1;
      pool_node_addr[1]  = NODE_AW'(CHILD);
      pool_node_wdata[1] = child_node;
    end
    if (setup || setup_row_q) begin
      pool_run_en[0]    = 1'b1;
      pool_run_we[0]    = 1'b1;
      pool_run_row[0]   = RUN_ROW_AW'(setup_row_q);
      pool_run_wmask[0] = '1;
      pool_run_wdata[0] = setup_row_q ? root_row1 : root_row0;
    end
    if (root_rewrite) begin
      pool_run_en[0]    = 1'b1;
      pool_run_we[0]    = 1'b1;
      pool_run_row[0]   = ROOT_SHORT[RUN_AW-1:RUN_BANK_W];
      pool_run_wmask[0] = RUN_BANKS'(1) << ROOT_SHORT[RUN_BANK_W-1:0];
      pool_run_wdata[0] = root_row0;
    end
    if (setup) begin
      pool_run_en[1]    = 1'b1;
      pool_run_we[1]    = 1'b1;
      pool_run_row[1]   = '0;
      pool_run_wmask[1] = '1;
      pool_run_wdata[1] = child_row0;
    end
    if (setup_row_q || rewrite) begin
      pool_run_en[1]    = 1'b1;
      pool_run_we[1]    = 1'b1;
      pool_run_row[1]   = CHILD_TAIL[RUN_AW-1:RUN_BANK_W];
      pool_run_wmask[1] = RUN_BANKS'(1) << CHILD_TAIL[RUN_BANK_W-1:0];
      pool_run_wdata[1] = child_tail_row;
    end
  end

  // Place the pushed leaf in its bank of the tail row, and pick the root's leaf of 1/1
  assign root_short = (add_route_q == root_rewrite) ? pushed_with : pushed_without;

  always_comb begin
    child_tail_row = '0;
    child_tail_row[CHILD_TAIL[RUN_BANK_W-1:0]] =
        (add_route_q == rewrite) ? pushed_with : pushed_without;
  end

  // Offer IPv6 keys of VRF 0 on one lane after the table is in place, and
  // take every result
  always_comb begin
    if (started && !rst) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assume (key_tdata[lane].family == FAMILY_V6);
        assume (key_tdata[lane].vrf == '0);
      end
      assume (!key_tvalid[LANE] || setup_done_q);
      assume (res_tready[LANE]);
      assume (!key_tvalid[1-LANE]);
    end
  end

  // Watch one key and find its result by counting
  assign key_fire    = key_tvalid[LANE] && key_tready[LANE];
  assign res_fire    = res_tvalid[LANE] && res_tready[LANE];
  assign watch_start = key_fire && watch_pick && !watch_taken_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_q   <= '0;
      watch_taken_q   <= 1'b0;
      watch_pending_q <= 1'b0;
      ahead_q         <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(key_fire) - COUNT_W'(res_fire);
      if (watch_start) begin
        watch_taken_q   <= 1'b1;
        watch_pending_q <= 1'b1;
        ahead_q         <= outstanding_q - COUNT_W'(res_fire);
        watched_dst_q   <= key_tdata[LANE].dst;
        watched_late_q  <= (published_q || publish) && (rewritten_q || rewrite) &&
            (root_rewritten_q || root_rewrite);
      end else if (watch_pending_q && res_fire) begin
        if (ahead_q == '0) begin
          watch_pending_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Compare with the longest match before and after the change
  assign answer_old = longest_match(watched_dst_q, !add_route_q);
  assign answer_new = longest_match(watched_dst_q, add_route_q);
  assign seen = '{
          status: res_tdata[LANE].status,
          is_default: res_tdata[LANE].is_default,
          len: res_tdata[LANE].len,
          nh_index: res_tdata[LANE].nh_index
      };

  always_comb begin
    if (started && !rst && res_fire && watch_pending_q && (ahead_q == '0)) begin
      result_old_or_new : assert ((seen == answer_old) || (seen == answer_new));
      if (watched_late_q) begin
        result_new_after_publish : assert (seen == answer_new);
      end
    end
  end

  // Follow a root run read presented in the cycle after the root rewrite
  // With a write latency of 2 the rewrite lands after the read is presented
  // and before the read samples its tile. The read still returns the new word.
  if (LANE == 0) begin : g_lane0_read
    assign lane_run_en    = u_path.rd0_if[0].run_en[0];
    assign lane_run_addr  = u_path.rd0_if[0].run_addr[0];
    assign lane_run_rdata = u_path.rd0_if[0].run_rdata;
  end else begin : g_lane1_read
    assign lane_run_en    = u_path.rd1_if[0].run_en[0];
    assign lane_run_addr  = u_path.rd1_if[0].run_addr[0];
    assign lane_run_rdata = u_path.rd1_if[0].run_rdata;
  end

  assign window_read = root_rewrite_q && lane_run_en && (lane_run_addr == ROOT_SHORT);

  always_ff @(posedge clk) begin
    if (rst) begin
      root_rewrite_q <= 1'b0;
      window_q       <= '0;
    end else begin
      root_rewrite_q <= root_rewrite;
      window_q       <= ROOT_RUN_LAT'({window_q, window_read});
    end
  end

  always_comb begin
    if (started && !rst && window_q[ROOT_RUN_LAT-1]) begin
      window_new_word : assert (lane_run_rdata == (add_route_q ? pushed_with : pushed_without));
    end
  end

`ifdef GR_COVER
  always_comb begin
    if (started && !rst && window_q[ROOT_RUN_LAT-1]) begin
      rewrite_in_read_window : cover (lane_run_rdata == (add_route_q ? pushed_with : pushed_without));
    end
  end

  // Show results of both tables from keys in flight across the writes, a
  // covered address that switches before the publish, and an old tail word
  // returned after its rewrite
  always_comb begin
    if (started && !rst && res_fire && watch_pending_q && (ahead_q == '0) &&
        (answer_old != answer_new)) begin
      old_answer_seen :
      cover (!watched_late_q && published_q && rewritten_q && (seen == answer_old));
      new_answer_seen : cover (seen == answer_new);
      rewrite_first_seen :
      cover (!published_q && rewritten_q && (watched_dst_q[ADDR_W-1-:2] == 2'b11)
                                  && (seen == answer_new));
      tail_old_seen :
      cover (!watched_late_q && rewritten_q && (watched_dst_q[ADDR_W-1-:2] == 2'b11)
                             && (seen == answer_old));
    end
  end
`endif

endmodule
