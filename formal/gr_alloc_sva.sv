// Reclamation assertions

module gr_alloc_sva
  import gr_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            start,
    input logic                            node_ack,
    input logic                            node_ok,
    input logic [NODE_AW-1:0]              node_index,
    input logic [LEVEL_W-1:0]              node_level,
    input logic                            run_ack,
    input logic                            run_ok,
    input logic [ RUN_AW-1:0]              run_base,
    input logic [LEVEL_W-1:0]              run_level,
    input logic [ORDER_W-1:0]              run_order,
    input logic                            retire_valid,
    input logic                            retire_ready,
    input blk_t                            retire_blk,
    input logic                            publish_grant,
    input logic                            abort_done,
    input logic                            free_valid,
    input logic                            free_accept,
    input blk_t                            free_blk,
    input logic [EPOCH_W-1:0]              epoch,
    input logic [  LANES-1:0]              admit,
    input logic [  LANES-1:0]              release_valid,
    input logic [  LANES-1:0][EPOCH_W-1:0] release_epoch,
    input logic [ EPOCHS-1:0]              batch_valid,
    input logic [ EPOCHS-1:0][EPOCH_W-1:0] batch_tag
);

  typedef enum logic [1:0] {
    OWN_PENDING,
    OWN_LIVE,
    OWN_RETIRED,
    OWN_LIMBO
  } own_e;

  typedef struct {
    own_e        state;
    int unsigned drain[LANES];
  } owner_t;

  // Blocks owned by the rebuilder or by limbo, keyed by descriptor
  owner_t owners[blk_t];
  int unsigned lane_inflight[LANES];
  int unsigned epoch_inflight[EPOCHS];

  blk_t granted_blk;
  logic granted_block;
  logic free_fire;
  logic grant_conflict_q;
  logic free_live_q;
  logic free_undrained_q;
  logic next_epoch_busy_q;
  logic next_tag_waiting_q;

  // Check nothing before the first reset
  // The unit's reset comes from a registered tree, so in the first cycles of
  // a run it is unknown and the unit holds random state.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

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

  assign granted_block = (node_ack && node_ok) || (run_ack && run_ok);
  assign free_fire = free_valid && free_accept;

  always_comb begin
    granted_blk = '0;
    if (run_ack) begin
      granted_blk.kind  = BLK_RUN;
      granted_blk.level = run_level;
      granted_blk.order = run_order;
      granted_blk.addr  = run_base;
    end else begin
      granted_blk.kind  = BLK_NODE;
      granted_blk.level = node_level;
      granted_blk.addr  = RUN_AW'(node_index);
    end
  end

  // The owner list is updated in place, one step after another
  /* verilator lint_off BLKSEQ */
  // Compare the blocks of the cycle with the owned ones, then follow
  // ownership through allocation, retirement, publish and reclamation. The
  // comparison is registered because the owner list lives in this process,
  // so every check below reports one cycle after its event.
  always_ff @(posedge clk) begin
    logic grant_conflict;
    logic free_live;
    logic free_undrained;
    logic next_tag_waiting;

    grant_conflict   = 1'b0;
    free_live        = 1'b0;
    free_undrained   = 1'b0;
    next_tag_waiting = 1'b0;
    foreach (owners[blk]) begin
      if (granted_block && blocks_overlap(granted_blk, blk)) begin
        grant_conflict = 1'b1;
      end
      if (free_fire && blocks_overlap(free_blk, blk)) begin
        if ((owners[blk].state == OWN_LIVE) || (owners[blk].state == OWN_RETIRED)) begin
          free_live = 1'b1;
        end
        if (owners[blk].state == OWN_LIMBO) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (owners[blk].drain[lane] != 0) begin
              free_undrained = 1'b1;
            end
          end
        end
      end
    end
    for (int batch = 0; batch < EPOCHS; batch++) begin
      if (batch_valid[batch] && (batch_tag[batch] == EPOCH_W'(epoch + 1'b1))) begin
        next_tag_waiting = 1'b1;
      end
    end
    grant_conflict_q   <= grant_conflict;
    free_live_q        <= free_live;
    free_undrained_q   <= free_undrained;
    next_tag_waiting_q <= publish_grant && next_tag_waiting;
    next_epoch_busy_q  <= publish_grant && (epoch_inflight[EPOCH_W'(epoch+1'b1)] != 0);

    if (rst) begin
      owners.delete();
      for (int lane = 0; lane < LANES; lane++) begin
        lane_inflight[lane] = 0;
      end
      for (int tag = 0; tag < EPOCHS; tag++) begin
        epoch_inflight[tag] = 0;
      end
    end else begin
      foreach (owners[blk]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (release_valid[lane] && (owners[blk].drain[lane] != 0)) begin
            owners[blk].drain[lane]--;
          end
        end
      end
      if (free_fire && owners.exists(free_blk) && (owners[free_blk].state == OWN_LIMBO)) begin
        owners.delete(free_blk);
      end
      if (publish_grant || start || abort_done) begin
        foreach (owners[blk]) begin
          if ((owners[blk].state == OWN_PENDING) && abort_done) begin
            owners.delete(blk);
          end else if (owners[blk].state == OWN_PENDING) begin
            owners[blk].state = OWN_LIVE;
          end else if ((owners[blk].state == OWN_RETIRED) && publish_grant) begin
            owners[blk].state = OWN_LIMBO;
            for (int lane = 0; lane < LANES; lane++) begin
              owners[blk].drain[lane] = lane_inflight[lane] + 32'(admit[lane]) -
                  32'(release_valid[lane]);
            end
          end else if (owners[blk].state == OWN_RETIRED) begin
            owners[blk].state = OWN_LIVE;
          end
        end
      end
      if (retire_valid && retire_ready && owners.exists(
              retire_blk
          ) && (owners[retire_blk].state == OWN_LIVE)) begin
        owners[retire_blk].state = OWN_RETIRED;
      end
      if (granted_block) begin
        owners[granted_blk] = '{state: OWN_PENDING, drain: '{default: 0}};
      end
      for (int lane = 0; lane < LANES; lane++) begin
        lane_inflight[lane] = lane_inflight[lane] + 32'(admit[lane]) - 32'(release_valid[lane]);
        if (admit[lane]) begin
          epoch_inflight[epoch]++;
        end
        if (release_valid[lane] && (epoch_inflight[release_epoch[lane]] != 0)) begin
          epoch_inflight[release_epoch[lane]]--;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  grant_next_epoch_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !next_epoch_busy_q);

  grant_next_tag_clear :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !next_tag_waiting_q);

  block_unowned_on_grant :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !grant_conflict_q);

  block_not_live_on_free :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !free_live_q);

  block_drained_on_free :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !free_undrained_q);

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_alloc gr_alloc_sva u_alloc_sva (
    .clk          (clk),
    .rst          (&rst),
    .start        (alloc.start),
    .node_ack     (alloc.node_ack),
    .node_ok      (alloc.node_ok),
    .node_index   (alloc.node_index),
    .node_level   (alloc.node_level),
    .run_ack      (alloc.run_ack),
    .run_ok       (alloc.run_ok),
    .run_base     (alloc.run_base),
    .run_level    (alloc.run_level),
    .run_order    (alloc.run_order),
    .retire_valid (alloc.retire_valid),
    .retire_ready (alloc.retire_ready),
    .retire_blk   (alloc.retire_blk),
    .publish_grant(alloc.publish_grant),
    .abort_done   (alloc.abort_done),
    .free_valid   (free_valid),
    .free_accept  (free_accept),
    .free_blk     (free_blk),
    .epoch        (epoch.epoch),
    .admit        (epoch.admit),
    .release_valid(epoch.release_valid),
    .release_epoch(epoch.release_epoch),
    .batch_valid  (u_limbo.batch_valid_q),
    .batch_tag    (u_limbo.batch_tag_q)
);
