// Allocator reclamation proof

module gr_alloc_harness
  import gr_pkg::*;
#(
    parameter int unsigned PIPE_DEPTH = 3,
    parameter int unsigned SLOTS = 4
) (
    input logic clk,
    input logic rst,

    // Lookups entering the modelled pipeline
    input logic [LANES-1:0] admit,

    // Rebuilder side of the allocator port
    input logic                     start,
    input logic                     add_cmd,
    input logic                     node_req,
    input logic [      LEVEL_W-1:0] node_level,
    input logic                     run_req,
    input logic [      LEVEL_W-1:0] run_level,
    input logic [      ORDER_W-1:0] run_order,
    input logic                     retire_valid,
    input logic [$clog2(SLOTS)-1:0] retire_slot,
    input logic                     publish_req,
    input logic                     abort
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WAIT_W = $clog2(PIPE_DEPTH + 2);

  typedef enum logic [2:0] {
    SLOT_EMPTY,
    SLOT_PENDING,
    SLOT_LIVE,
    SLOT_RETIRED,
    SLOT_LIMBO
  } slot_state_e;

  logic started = 1'b0;

  gr_alloc_if alloc_if ();
  gr_epoch_if epoch_if ();
  gr_csr_if csr_if ();

  // Modelled lookup pipeline
  logic        [PIPE_DEPTH-1:0][  LANES-1:0]              pipe_valid_q;
  logic        [PIPE_DEPTH-1:0][  LANES-1:0][EPOCH_W-1:0] pipe_epoch_q;
  logic        [   EPOCH_W-1:0]                           next_epoch;

  // Shadow table of blocks owned by the rebuilder or by limbo
  slot_state_e [     SLOTS-1:0]                           slot_state_q;
  blk_t        [     SLOTS-1:0]                           slot_blk_q;
  logic        [     SLOTS-1:0][EPOCH_W-1:0]              slot_tag_q;
  logic        [     SLOTS-1:0][ WAIT_W-1:0]              slot_wait_q;

  logic                                                   slot_free_found;
  logic        [    SLOT_W-1:0]                           slot_free_index;
  logic                                                   granted_block;
  blk_t                                                   granted_blk;
  logic                                                   free_fire;
  blk_t                                                   free_blk;
  logic                                                   retire_fire;
  logic                                                   next_epoch_busy;
  logic        [    WAIT_W-1:0]                           drain_wait;
  logic                                                   next_tag_waiting;
  logic                                                   grant_conflict;
  logic                                                   free_live;
  logic                                                   free_undrained;
  logic                                                   limbo_reclaim;
  logic                                                   reclaimed_q;

  logic                                                   node_wait_q;
  logic        [   LEVEL_W-1:0]                           node_level_q;
  logic                                                   run_wait_q;
  logic        [   LEVEL_W-1:0]                           run_level_q;
  logic        [   ORDER_W-1:0]                           run_order_q;
  logic                                                   publish_wait_q;
  logic                                                   abort_wait_q;
  logic                                                   publish_done_q;
  logic                                                   abort_done_q;

  gr_alloc u_alloc (
      .clk  (clk),
      .rst  (rst),
      .alloc(alloc_if.alloc),
      .epoch(epoch_if.alloc),
      .csr  (csr_if.alloc)
  );

  function automatic logic blocks_overlap(input blk_t first, input blk_t second);
    logic [ORDER_W-1:0] order;
    if ((first.kind != second.kind) || (first.level != second.level)) begin
      return 1'b0;
    end
    if (first.kind == BLK_NODE) begin
      return first.addr == second.addr;
    end
    order = (first.order > second.order) ? first.order : second.order;
    return (first.addr >> order) == (second.addr >> order);
  endfunction

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Drive the rebuilder side
  assign alloc_if.start        = start;
  assign alloc_if.add_cmd      = add_cmd;
  assign alloc_if.node_req     = node_req;
  assign alloc_if.node_level   = node_level;
  assign alloc_if.run_req      = run_req;
  assign alloc_if.run_level    = run_level;
  assign alloc_if.run_order    = run_order;
  assign alloc_if.retire_valid = retire_valid;
  assign alloc_if.retire_blk   = slot_blk_q[retire_slot];
  assign alloc_if.publish_req  = publish_req;
  assign alloc_if.abort        = abort;

  // Model the lookup pipeline at a fixed depth
  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q[0] <= admit;
      for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
        pipe_valid_q[stage] <= pipe_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_epoch_q[0] <= {LANES{epoch_if.epoch}};
    for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
      pipe_epoch_q[stage] <= pipe_epoch_q[stage-1];
    end
  end

  assign epoch_if.admit         = admit & {LANES{!rst}};
  assign epoch_if.release_valid = pipe_valid_q[PIPE_DEPTH-1];
  assign epoch_if.release_epoch = pipe_epoch_q[PIPE_DEPTH-1];
  assign next_epoch             = epoch_if.epoch + 1'b1;

  // Count the cycles until the lookups admitted so far have made their
  // last read
  always_comb begin
    drain_wait = '0;
    for (int stage = PIPE_DEPTH - 1; stage >= 0; stage--) begin
      if (pipe_valid_q[stage] != '0) begin
        drain_wait = WAIT_W'(PIPE_DEPTH - 1 - stage);
      end
    end
    if (epoch_if.admit != '0) begin
      drain_wait = WAIT_W'(PIPE_DEPTH);
    end
  end

  // Track the open handshakes of the rebuilder
  always_ff @(posedge clk) begin
    if (rst) begin
      node_wait_q    <= 1'b0;
      run_wait_q     <= 1'b0;
      publish_wait_q <= 1'b0;
      abort_wait_q   <= 1'b0;
      publish_done_q <= 1'b0;
      abort_done_q   <= 1'b0;
    end else begin
      node_wait_q    <= node_req && !alloc_if.node_ack;
      run_wait_q     <= run_req && !alloc_if.run_ack;
      publish_wait_q <= publish_req && !alloc_if.publish_grant;
      abort_wait_q   <= abort && !alloc_if.abort_done;
      publish_done_q <= alloc_if.publish_grant;
      abort_done_q   <= alloc_if.abort_done;
    end
    node_level_q <= node_level;
    run_level_q  <= run_level;
    run_order_q  <= run_order;
  end

  // Assume the rebuilder protocol
  always_comb begin
    if (started && !rst) begin
      if (node_wait_q) begin
        assume (node_req && (node_level == node_level_q));
      end
      if (run_wait_q) begin
        assume (run_req && (run_level == run_level_q) && (run_order == run_order_q));
      end
      if (publish_wait_q) begin
        assume (publish_req);
      end
      if (abort_wait_q) begin
        assume (abort);
      end
      if (publish_done_q) begin
        assume (!publish_req);
      end
      if (abort_done_q) begin
        assume (!abort);
      end
      assume (!(node_req && run_req));
      assume (!(publish_req && abort));
      if (node_req || run_req) begin
        assume (slot_free_found && !publish_req && !abort);
      end
      if (start) begin
        assume (!node_req && !run_req && !publish_req && !abort && !retire_valid);
      end
      if (retire_valid) begin
        assume (!node_req && !run_req && (slot_state_q[retire_slot] == SLOT_LIVE));
      end
      assume (run_order <= ORDER_W'(MAX_ORDER));
    end
  end

  // Find an empty shadow slot
  always_comb begin
    slot_free_found = 1'b0;
    slot_free_index = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_state_q[slot] == SLOT_EMPTY) begin
        slot_free_found = 1'b1;
        slot_free_index = SLOT_W'(slot);
      end
    end
  end

  // Describe the block handed out this cycle
  assign granted_block = (alloc_if.node_ack && alloc_if.node_ok) ||
                         (alloc_if.run_ack && alloc_if.run_ok);

  always_comb begin
    granted_blk = '0;
    if (alloc_if.run_ack) begin
      granted_blk.kind  = BLK_RUN;
      granted_blk.level = run_level;
      granted_blk.order = run_order;
      granted_blk.addr  = alloc_if.run_base;
    end else begin
      granted_blk.kind  = BLK_NODE;
      granted_blk.level = node_level;
      granted_blk.addr  = RUN_AW'(alloc_if.node_index);
    end
  end

  // Observe blocks returned to the free structures
  assign free_fire   = u_alloc.free_valid && u_alloc.free_accept;
  assign free_blk    = u_alloc.free_blk;
  assign retire_fire = retire_valid && alloc_if.retire_ready;

  // Update the shadow table
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_state_q <= {SLOTS{SLOT_EMPTY}};
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_wait_q[slot] != '0) begin
          slot_wait_q[slot] <= slot_wait_q[slot] - 1'b1;
        end
        case (slot_state_q[slot])
          SLOT_PENDING: begin
            if (alloc_if.publish_grant || start) begin
              slot_state_q[slot] <= SLOT_LIVE;
            end else if (alloc_if.abort_done) begin
              slot_state_q[slot] <= SLOT_EMPTY;
            end
          end
          SLOT_LIVE: begin
            if (retire_fire && (retire_slot == SLOT_W'(slot))) begin
              slot_state_q[slot] <= SLOT_RETIRED;
            end
          end
          SLOT_RETIRED: begin
            if (alloc_if.publish_grant) begin
              slot_state_q[slot] <= SLOT_LIMBO;
              slot_tag_q[slot]   <= epoch_if.epoch;
              slot_wait_q[slot]  <= drain_wait;
            end else if (start || alloc_if.abort_done) begin
              slot_state_q[slot] <= SLOT_LIVE;
            end
          end
          SLOT_LIMBO: begin
            if (free_fire && (free_blk == slot_blk_q[slot])) begin
              slot_state_q[slot] <= SLOT_EMPTY;
            end
          end
          default: ;
        endcase
      end
      if (granted_block) begin
        slot_state_q[slot_free_index] <= SLOT_PENDING;
        slot_blk_q[slot_free_index]   <= granted_blk;
      end
    end
  end

  // Gather the conflicts of this cycle
  always_comb begin
    next_epoch_busy  = 1'b0;
    next_tag_waiting = 1'b0;
    grant_conflict   = 1'b0;
    free_live        = 1'b0;
    free_undrained   = 1'b0;
    limbo_reclaim    = 1'b0;
    for (int stage = 0; stage < PIPE_DEPTH; stage++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pipe_valid_q[stage][lane] && (pipe_epoch_q[stage][lane] == next_epoch)) begin
          next_epoch_busy = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((slot_state_q[slot] == SLOT_LIMBO) && (slot_tag_q[slot] == next_epoch)) begin
        next_tag_waiting = 1'b1;
      end
      if ((slot_state_q[slot] != SLOT_EMPTY) && blocks_overlap(granted_blk, slot_blk_q[slot])) begin
        grant_conflict = 1'b1;
      end
      if (((slot_state_q[slot] == SLOT_LIVE) || (slot_state_q[slot] == SLOT_RETIRED)) &&
          blocks_overlap(
              free_blk, slot_blk_q[slot]
          )) begin
        free_live = 1'b1;
      end
      if ((slot_state_q[slot] == SLOT_LIMBO) && free_fire && (free_blk == slot_blk_q[slot])) begin
        limbo_reclaim = 1'b1;
      end
      if ((slot_state_q[slot] == SLOT_LIMBO) && (slot_wait_q[slot] != '0) && blocks_overlap(
              free_blk, slot_blk_q[slot]
          )) begin
        free_undrained = 1'b1;
      end
    end
  end

  // Check the publish rule and the ownership of every block handed out or returned
  always_comb begin
    if (started && !rst) begin
      grant_next_epoch_idle : assert (!alloc_if.publish_grant || !next_epoch_busy);
      grant_next_tag_clear : assert (!alloc_if.publish_grant || !next_tag_waiting);
      block_unowned_on_grant : assert (!granted_block || !grant_conflict);
      block_not_live_on_free : assert (!free_fire || !free_live);
      block_drained_on_free : assert (!free_fire || !free_undrained);
      node_request_unstalled : assert (!u_alloc.node_alloc_valid[1] || u_alloc.node_alloc_ready[1]);
    end
  end

`ifdef GR_COVER
  // Show a block retired, reclaimed from limbo and handed out again
  always_ff @(posedge clk) begin
    if (rst) begin
      reclaimed_q <= 1'b0;
    end else if (limbo_reclaim) begin
      reclaimed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      limbo_reclaimed : cover (limbo_reclaim);
      block_reused : cover (reclaimed_q && granted_block);
    end
  end
`endif

endmodule
