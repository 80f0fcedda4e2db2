// Node and run allocator with epoch reclamation

module gr_alloc
  import gr_pkg::*;
  import gr_ram_pkg::*;
#(
    parameter int unsigned RESETS = 1
) (
    input logic              clk,
    input logic [RESETS-1:0] rst,
          gr_alloc_if.alloc alloc,
          gr_epoch_if.alloc epoch,
          gr_csr_if.alloc   csr
);

  // List bounds
  localparam int unsigned RETIRE_MAX = 1024;
  localparam int unsigned PENDING_MAX = 1024;
  localparam int unsigned LIMBO_DEPTH = 2 * RETIRE_MAX;
  localparam int unsigned INFLIGHT_W = 8;

  // Delete reserve of every level
  // A delete copies one node per level, with up to two more runs. A dense
  // copy takes a head block of order 3 to 8 and a tail block of order 0 up
  // to the head order. One block of every order from 0 up holds any such
  // pair, because the buddy splits a larger reserve block when the head
  // has already taken the tail's order.
  localparam int unsigned NODE_RESERVE = 1;

  // Spread the reset copies over the register groups and submodules
  localparam int unsigned RESULT_RESET = 2;
  localparam int unsigned EPOCH_RESET = 3;
  localparam int unsigned LIMBO_RESET = EPOCH_RESET + EPOCH_RESETS;

  logic [ALLOC_RESETS-1:0] group_rst;

  for (genvar group = 0; group < ALLOC_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_ISSUE,
    REQ_WAIT,
    REQ_ACK
  } req_state_e;

  typedef enum logic [1:0] {
    ABORT_IDLE,
    ABORT_WALK,
    ABORT_DRAIN,
    ABORT_DONE
  } abort_state_e;

  req_state_e                              req_state_q;
  abort_state_e                            abort_state_q;
  logic                                    req_run_q;
  logic                                    prefer_run_q;
  logic         [LEVEL_W-1:0]              req_level_q;
  logic         [ORDER_W-1:0]              req_order_q;
  logic                                    req_ok_q;
  logic                                    req_split_q;
  logic         [ RUN_AW-1:0]              req_result_q;
  logic                                    grant_q;

  // Level 0 has no node pool, so bit 0 of the node request and free
  // vectors goes nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ LEVELS-1:0]              node_alloc_valid;
  logic         [ LEVELS-1:0]              node_free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ LEVELS-1:0]              node_alloc_ready;
  logic         [ LEVELS-1:0]              node_done;
  logic         [ LEVELS-1:0]              node_done_ok;
  logic         [ LEVELS-1:0][NODE_AW-1:0] node_done_index;
  logic         [ LEVELS-1:0]              node_free_ready;
  logic         [ LEVELS-1:0]              node_busy;
  logic         [ LEVELS-1:0]              run_init_done;
  logic         [ LEVELS-1:0]              run_alloc_valid;
  logic         [ LEVELS-1:0]              run_alloc_ready;
  logic         [ LEVELS-1:0]              run_done;
  logic         [ LEVELS-1:0]              run_done_ok;
  logic         [ LEVELS-1:0][ RUN_AW-1:0] run_done_base;
  logic         [ LEVELS-1:0]              run_free_valid;
  logic         [ LEVELS-1:0]              run_free_ready;
  logic         [ LEVELS-1:0]              run_busy;

  logic                                    init_done;
  logic                                    reserve_allowed;
  logic                                    engine_ready;
  logic                                    engine_done;
  logic                                    engine_ok;
  logic         [ RUN_AW-1:0]              engine_result;
  logic                                    reject;
  logic                                    pick_run;
  logic                                    picked;
  logic                                    engines_busy;

  logic         [EPOCH_W-1:0]              next_epoch;
  logic         [EPOCH_W-1:0]              oldest_epoch;
  logic                                    next_empty;
  logic                                    publish_ok;
  logic                                    retire_hold;
  logic                                    retire_list_full;
  logic                                    list_drop;
  logic                                    limbo_valid;
  logic                                    limbo_ready;
  blk_t                                    limbo_blk;
  logic                                    limbo_drained;
  logic                                    pending_record;
  blk_t                                    pending_blk;
  logic                                    pending_clear;
  logic                                    pending_full;
  logic                                    pending_walk;
  logic                                    pending_walk_done;
  logic                                    pending_valid;
  logic                                    pending_ready;
  blk_t                                    pending_out;

  logic                                    free_valid;
  blk_t                                    free_blk;
  logic                                    free_accept;

  assign init_done = &run_init_done;
  assign reserve_allowed = !alloc.add_cmd;
  assign engines_busy = |node_busy || |run_busy;

  // Epochs
  gr_alloc_epoch #(
      .CNT_W (INFLIGHT_W),
      .RESETS(EPOCH_RESETS)
  ) u_epoch (
      .clk          (clk),
      .rst          (group_rst[EPOCH_RESET+:EPOCH_RESETS]),
      .admit        (epoch.admit),
      .release_valid(epoch.release_valid),
      .release_epoch(epoch.release_epoch),
      .advance      (grant_q),
      .epoch        (epoch.epoch),
      .next_epoch   (next_epoch),
      .oldest       (oldest_epoch),
      .next_empty   (next_empty),
      .inflight     (csr.epoch_inflight)
  );

  // Retire list and limbo
  gr_alloc_limbo #(
      .DEPTH     (LIMBO_DEPTH),
      .RETIRE_MAX(RETIRE_MAX),
      .RESETS    (LIMBO_RESETS)
  ) u_limbo (
      .clk         (clk),
      .rst         (group_rst[LIMBO_RESET+:LIMBO_RESETS]),
      .retire_valid(alloc.retire_valid),
      .retire_ready(alloc.retire_ready),
      .retire_blk  (alloc.retire_blk),
      .retire_hold (retire_hold),
      .retire_full (retire_list_full),
      .drop        (list_drop),
      .publish     (grant_q),
      .epoch       (epoch.epoch),
      .next_epoch  (next_epoch),
      .oldest      (oldest_epoch),
      .publish_ok  (publish_ok),
      .out_valid   (limbo_valid),
      .out_ready   (limbo_ready),
      .out_blk     (limbo_blk),
      .used        (csr.limbo_used),
      .empty       (limbo_drained)
  );

  // Pending allocations of the command
  gr_alloc_pending #(
      .DEPTH(PENDING_MAX)
  ) u_pending (
      .clk       (clk),
      .rst       (group_rst[1]),
      .record    (pending_record),
      .record_blk(pending_blk),
      .clear     (pending_clear),
      .full      (pending_full),
      .walk      (pending_walk),
      .walk_done (pending_walk_done),
      .out_valid (pending_valid),
      .out_ready (pending_ready),
      .out_blk   (pending_out)
  );

  // Free structures per level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned BUDDY_RESET = alloc_level_reset(level) + ((level > 0) ? NODE_RESETS : 0);
    localparam int unsigned BUDDY_RESETS = buddy_resets(RUN_DEPTH[level], MAX_ORDER);

    // The reserve never holds more than 16 bits can count
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NODE_AW:0] node_reserve;
    logic [ RUN_AW:0] run_reserve;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : g_root
      assign node_alloc_ready[level] = 1'b1;
      assign node_done[level] = 1'b0;
      assign node_done_ok[level] = 1'b0;
      assign node_done_index[level] = '0;
      assign node_free_ready[level] = 1'b1;
      assign node_busy[level] = 1'b0;
      assign csr.node_used[level] = '0;
      assign node_reserve = '0;
    end else begin : g_node
      localparam int unsigned NODE_LEVEL_AW = $clog2(NODE_DEPTH[level]);
      // Read the list at its write latency, which a refill after a push needs
      localparam int unsigned NODE_LIST_LAT = ram_1r1w_lat(NODE_LEVEL_AW, NODE_DEPTH[level]);

      // Size the head registers for one request every four cycles
      // Two registers cover a read latency of up to three cycles, and each
      // further four cycles of latency add one.
      localparam int unsigned NODE_PREFETCH = NODE_LIST_LAT / 4 + 2;

      gr_alloc_node #(
          .DEPTH   (NODE_DEPTH[level]),
          .RESERVE (NODE_RESERVE),
          .INDEX_W (NODE_AW),
          .WR_LAT  (NODE_LIST_LAT),
          .RD_LAT  (NODE_LIST_LAT),
          .PREFETCH(NODE_PREFETCH),
          .RESETS  (NODE_RESETS)
      ) u_node (
          .clk          (clk),
          .rst          (group_rst[alloc_level_reset(level)+:NODE_RESETS]),
          .alloc_valid  (node_alloc_valid[level]),
          .alloc_ready  (node_alloc_ready[level]),
          .alloc_reserve(reserve_allowed),
          .done         (node_done[level]),
          .done_ok      (node_done_ok[level]),
          .done_index   (node_done_index[level]),
          .free_valid   (node_free_valid[level]),
          .free_ready   (node_free_ready[level]),
          .free_index   (NODE_LEVEL_AW'(free_blk.addr)),
          .used         (csr.node_used[level]),
          .reserve_held (node_reserve),
          .busy         (node_busy[level])
      );
    end

    gr_alloc_buddy #(
        .DEPTH    (RUN_DEPTH[level]),
        .MAX_ORDER(MAX_ORDER),
        .ADDR_W   (RUN_AW),
        .ORDER_W  (ORDER_W),
        .RESETS   (BUDDY_RESETS)
    ) u_buddy (
        .clk          (clk),
        .rst          (group_rst[BUDDY_RESET+:BUDDY_RESETS]),
        .init_done    (run_init_done[level]),
        .alloc_valid  (run_alloc_valid[level]),
        .alloc_ready  (run_alloc_ready[level]),
        .alloc_order  (req_order_q),
        .alloc_reserve(reserve_allowed),
        .alloc_split  (limbo_drained),
        .done         (run_done[level]),
        .done_ok      (run_done_ok[level]),
        .done_base    (run_done_base[level]),
        .free_valid   (run_free_valid[level]),
        .free_ready   (run_free_ready[level]),
        .free_base    (free_blk.addr),
        .free_order   (free_blk.order),
        .used         (csr.run_used[level]),
        .reserve_words(run_reserve),
        .busy         (run_busy[level])
    );

    assign csr.reserve_level[level] = {16'(run_reserve), 16'(node_reserve)};

    assign node_alloc_valid[level] = (req_state_q == REQ_ISSUE) && !req_run_q &&
        (req_level_q == LEVEL_W'(level));
    assign run_alloc_valid[level] = (req_state_q == REQ_ISSUE) && req_run_q &&
        (req_level_q == LEVEL_W'(level));
    assign node_free_valid[level] = free_valid && (free_blk.kind == BLK_NODE) &&
        (free_blk.level == LEVEL_W'(level));
    assign run_free_valid[level] = free_valid && (free_blk.kind == BLK_RUN) &&
        (free_blk.level == LEVEL_W'(level));
  end

  // Select the engine of the request
  assign engine_ready = req_run_q ? run_alloc_ready[req_level_q] : node_alloc_ready[req_level_q];
  assign engine_done = req_run_q ? run_done[req_level_q] : node_done[req_level_q];
  assign engine_ok = req_run_q ? run_done_ok[req_level_q] : node_done_ok[req_level_q];
  assign engine_result = req_run_q ? run_done_base[req_level_q] :
      RUN_AW'(node_done_index[req_level_q]);

  // Alternate between node and run requests when both wait
  assign pick_run = alloc.run_req && (!alloc.node_req || prefer_run_q);
  assign picked = (alloc.run_req || alloc.node_req) && init_done &&
      (abort_state_q == ABORT_IDLE) && !alloc.abort;
  assign reject = pending_full || (!pick_run && (alloc.node_level == '0));

  // Serve one allocation at a time and record it as pending
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      req_state_q <= REQ_IDLE;
      prefer_run_q <= 1'b0;
      req_run_q <= 1'b0;
      req_level_q <= '0;
      req_order_q <= '0;
      req_ok_q <= 1'b0;
      req_split_q <= 1'b0;
    end else begin
      case (req_state_q)
        REQ_IDLE: begin
          if (picked) begin
            req_run_q <= pick_run;
            prefer_run_q <= !pick_run;
            req_level_q <= pick_run ? alloc.run_level : alloc.node_level;
            req_order_q <= pick_run ? alloc.run_order : '0;
            req_ok_q <= 1'b0;
            req_state_q <= reject ? REQ_ACK : REQ_ISSUE;
          end
        end
        REQ_ISSUE: begin
          if (engine_ready) begin
            req_split_q <= limbo_drained;
            req_state_q <= REQ_WAIT;
          end
        end
        REQ_WAIT: begin
          if (engine_done) begin
            req_ok_q <= engine_ok;
            req_state_q <= REQ_ACK;
          end
        end
        REQ_ACK: req_state_q <= REQ_IDLE;
        default: req_state_q <= REQ_IDLE;
      endcase
    end
  end

  // Keep the result of the request
  always_ff @(posedge clk) begin
    if (group_rst[RESULT_RESET]) begin
      req_result_q <= '0;
    end else if ((req_state_q == REQ_IDLE) && picked) begin
      req_result_q <= '0;
    end else if ((req_state_q == REQ_WAIT) && engine_done) begin
      req_result_q <= engine_result;
    end
  end

  assign pending_record = (req_state_q == REQ_WAIT) && engine_done && engine_ok;
  assign pending_blk = '{
          kind: req_run_q ? BLK_RUN : BLK_NODE,
          level: req_level_q,
          order: req_order_q,
          addr: engine_result
      };

  assign alloc.node_ack = (req_state_q == REQ_ACK) && !req_run_q;
  assign alloc.node_ok = req_ok_q;
  assign alloc.node_index = NODE_AW'(req_result_q);
  assign alloc.run_ack = (req_state_q == REQ_ACK) && req_run_q;
  assign alloc.run_ok = req_ok_q;
  assign alloc.run_base = req_result_q;

  // Return aborted allocations ahead of limbo
  assign free_valid = pending_valid || limbo_valid;
  assign free_blk = pending_valid ? pending_out : limbo_blk;
  assign free_accept = (free_blk.kind == BLK_RUN) ? run_free_ready[free_blk.level] :
      node_free_ready[free_blk.level];
  assign pending_ready = free_accept;
  assign limbo_ready = free_accept && !pending_valid;

  // Roll back an aborted command
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      abort_state_q <= ABORT_IDLE;
    end else begin
      case (abort_state_q)
        ABORT_IDLE: begin
          if (alloc.abort && (req_state_q == REQ_IDLE)) begin
            abort_state_q <= ABORT_WALK;
          end
        end
        ABORT_WALK: begin
          if (pending_walk_done) begin
            abort_state_q <= ABORT_DRAIN;
          end
        end
        ABORT_DRAIN: begin
          if (!engines_busy) begin
            abort_state_q <= ABORT_DONE;
          end
        end
        ABORT_DONE: abort_state_q <= ABORT_IDLE;
        default: abort_state_q <= ABORT_IDLE;
      endcase
    end
  end

  assign pending_walk = (abort_state_q == ABORT_WALK);
  assign alloc.abort_done = (abort_state_q == ABORT_DONE);
  assign list_drop = alloc.start || (abort_state_q == ABORT_DONE);
  assign pending_clear = alloc.start || grant_q || (abort_state_q == ABORT_DONE);

  // Grant a publish once the next epoch can be entered
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= alloc.publish_req && !grant_q && next_empty && publish_ok &&
          (abort_state_q == ABORT_IDLE) && !alloc.abort;
    end
  end

  assign alloc.publish_grant = grant_q;
  assign retire_hold = alloc.publish_req || alloc.abort || (abort_state_q != ABORT_IDLE);
  assign alloc.retire_full = retire_list_full || pending_full;

  // Hold limbo_empty low while refusing a run block that a reserve split
  // could have served. The rebuilder then waits for limbo and retries,
  // and the retry may split.
  assign alloc.limbo_empty = limbo_drained && !engines_busy &&
      !((req_state_q == REQ_ACK) && req_run_q && !req_ok_q && !req_split_q);
  assign csr.alloc_init_done = init_done;

endmodule
