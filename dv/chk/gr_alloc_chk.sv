// Allocator checker

module gr_alloc_chk
  import gr_pkg::*;
#(
    parameter int unsigned TRACK_NODES = 4096,
    parameter int unsigned TRACK_WORDS = 32768,
    parameter int unsigned INFLIGHT_W  = 8
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               node_req,
    input logic [LEVEL_W-1:0]                 node_level,
    input logic                               node_ack,
    input logic                               node_ok,
    input logic [NODE_AW-1:0]                 node_index,
    input logic                               run_req,
    input logic [LEVEL_W-1:0]                 run_level,
    input logic [ORDER_W-1:0]                 run_order,
    input logic                               run_ack,
    input logic                               run_ok,
    input logic [ RUN_AW-1:0]                 run_base,
    input logic                               publish_req,
    input logic                               publish_grant,
    input logic                               abort,
    input logic                               abort_done,
    input logic [EPOCH_W-1:0]                 epoch,
    input logic [  LANES-1:0]                 admit,
    input logic [  LANES-1:0]                 release_valid,
    input logic [  LANES-1:0][   EPOCH_W-1:0] release_epoch,
    input logic [ EPOCHS-1:0][INFLIGHT_W-1:0] inflight,
    input logic [EPOCH_W-1:0]                 oldest,
    input logic                               tag_conflict,
    input logic                               reclaim_issue,
    input logic [EPOCH_W-1:0]                 reclaim_tag,
    input logic                               free_valid,
    input logic                               free_accept,
    input blk_t                               free_blk,
    input logic [ LEVELS-1:0]                 list_grant,
    input logic [ LEVELS-1:0][   NODE_AW-1:0] list_grant_index,
    input logic [ LEVELS-1:0]                 list_return,
    input logic [NODE_AW-1:0]                 list_return_index,
    input logic [ LEVELS-1:0]                 list_wait,
    input logic [ LEVELS-1:0][     NODE_AW:0] node_used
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

  localparam int unsigned LARGEST = 1 << MAX_ORDER;
  localparam int unsigned NODE_BIT_W = $clog2(TRACK_NODES);
  localparam int unsigned WORD_BIT_W = $clog2(TRACK_WORDS);

  // The testbench reads the sum of these counts for its verdict
  int unsigned property_failures;
  int unsigned epoch_failures;
  int unsigned owner_failures;
  int unsigned list_failures;
  int unsigned failures;

  initial begin
    property_failures = 0;
    epoch_failures = 0;
    owner_failures = 0;
    list_failures = 0;
  end

  assign failures = property_failures + epoch_failures + owner_failures + list_failures;

  bit node_owned[LEVELS][TRACK_NODES];
  bit word_owned[LEVELS][TRACK_WORDS];

  // Every node of the free lists, taken or free
  bit list_taken[LEVELS][];
  int unsigned list_used[LEVELS];

  initial begin
    for (int level = 0; level < LEVELS; level++) begin
      list_taken[level] = new[NODE_DEPTH[level]];
      list_used[level]  = 0;
    end
  end

  // Handshakes
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_ack |-> node_req)
  else begin
    property_failures++;
    $error("node ack without a request");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_ack |=> !node_ack)
  else begin
    property_failures++;
    $error("two node acks for one request");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_ack |-> run_req)
  else begin
    property_failures++;
    $error("run ack without a request");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_ack |=> !run_ack)
  else begin
    property_failures++;
    $error("two run acks for one request");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) publish_grant |-> publish_req)
  else begin
    property_failures++;
    $error("grant without a publish request");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) publish_grant |=> !publish_grant)
  else begin
    property_failures++;
    $error("two grants for one publish");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) abort_done |-> abort)
  else begin
    property_failures++;
    $error("abort done without an abort");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) abort_done |=> !abort_done)
  else begin
    property_failures++;
    $error("two abort dones for one abort");
  end

  // Epoch rules
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      publish_grant |-> (inflight[EPOCH_W'(epoch + 1'b1)] == '0))
  else begin
    property_failures++;
    $error("grant while the next epoch has lookups in flight");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen) publish_grant |-> !tag_conflict)
  else begin
    property_failures++;
    $error("grant while limbo holds the next epoch's tag");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      reclaim_issue |-> (reclaim_tag != epoch) && (inflight[reclaim_tag] == '0) &&
      (EPOCH_W'(reclaim_tag - oldest) > EPOCH_W'(epoch - oldest)))
  else begin
    property_failures++;
    $error("limbo entry reclaimed while its epoch is open");
  end

  // Results in range
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      node_ack && node_ok |-> (node_level != '0) && (32'(node_index) < NODE_DEPTH[node_level]))
  else begin
    property_failures++;
    $error("node index out of range");
  end
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      run_ack && run_ok |-> (32'(run_order) <= MAX_ORDER) &&
      ((32'(run_base) & ((32'(1) << run_order) - 1)) == 0) &&
      (32'(run_base) + (32'(1) << run_order) <= RUN_DEPTH[run_level]))
  else begin
    property_failures++;
    $error("run block out of range or misaligned");
  end

  // Count lookups per epoch without underflow or overflow
  always @(posedge clk) begin
    if (!rst && reset_seen) begin
      for (int tag = 0; tag < EPOCHS; tag++) begin
        int releases;
        int admits;
        releases = 0;
        admits   = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (release_valid[lane] && (release_epoch[lane] == EPOCH_W'(tag))) begin
            releases++;
          end
          if (admit[lane] && (epoch == EPOCH_W'(tag))) begin
            admits++;
          end
        end
        assert (releases <= int'(inflight[tag]))
        else begin
          epoch_failures <= epoch_failures + 1;
          $error("epoch %0d counter underflow", tag);
        end
        assert (int'(inflight[tag]) + admits < (1 << INFLIGHT_W))
        else begin
          epoch_failures <= epoch_failures + 1;
          $error("epoch %0d counter overflow", tag);
        end
      end
    end
  end

  // Track ownership of the low addresses of every level
  // The shadow arrays are private to this block. Blocking updates keep
  // them out of the simulator's delayed-assignment queue.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst || !reset_seen) begin
      node_owned = '{default: 1'b0};
      word_owned = '{default: 1'b0};
    end else begin
      if (node_ack && node_ok && (32'(node_index) < TRACK_NODES)) begin
        assert (!node_owned[node_level][NODE_BIT_W'(node_index)])
        else begin
          owner_failures <= owner_failures + 1;
          $error("node %0d of level %0d handed out twice", node_index, node_level);
        end
        node_owned[node_level][NODE_BIT_W'(node_index)] = 1'b1;
      end
      if (run_ack && run_ok) begin
        for (int word = 0; word < LARGEST; word++) begin
          if ((word < (1 << run_order)) && (32'(run_base) + word < TRACK_WORDS)) begin
            assert (!word_owned[run_level][WORD_BIT_W'(32'(run_base)+word)])
            else begin
              owner_failures <= owner_failures + 1;
              $error("run word %0d of level %0d handed out twice", 32'(run_base) + word, run_level);
            end
            word_owned[run_level][WORD_BIT_W'(32'(run_base)+word)] = 1'b1;
          end
        end
      end
      if (free_valid && free_accept) begin
        if ((free_blk.kind == BLK_NODE) && (free_blk.level != '0) &&
            (32'(free_blk.addr) < TRACK_NODES)) begin
          assert (node_owned[free_blk.level][NODE_BIT_W'(free_blk.addr)])
          else begin
            owner_failures <= owner_failures + 1;
            $error("node %0d of level %0d freed while free", free_blk.addr, free_blk.level);
          end
          node_owned[free_blk.level][NODE_BIT_W'(free_blk.addr)] = 1'b0;
        end
        if (free_blk.kind == BLK_RUN) begin
          for (int word = 0; word < LARGEST; word++) begin
            if ((word < (1 << free_blk.order)) && (32'(free_blk.addr) + word < TRACK_WORDS)) begin
              assert (word_owned[free_blk.level][WORD_BIT_W'(32'(free_blk.addr)+word)])
              else begin
                owner_failures <= owner_failures + 1;
                $error("run word %0d of level %0d freed while free", 32'(free_blk.addr) + word,
                       free_blk.level);
              end
              word_owned[free_blk.level][WORD_BIT_W'(32'(free_blk.addr)+word)] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Follow every node through its free list and the prefetch registers
  // A count is compared after the grants of its cycle and before the
  // returns, because a return reaches node_used one cycle later than a grant.
  always @(posedge clk) begin
    if (rst || !reset_seen) begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int node = 0; node < int'(NODE_DEPTH[level]); node++) list_taken[level][node] = 1'b0;
        list_used[level] = 0;
      end
    end else begin
      for (int level = 1; level < LEVELS; level++) begin
        if (list_grant[level]) begin
          assert ((32'(list_grant_index[level]) < NODE_DEPTH[level]) &&
                  !list_taken[level][list_grant_index[level]])
          else begin
            list_failures <= list_failures + 1;
            $error("free list of level %0d granted node %0d, which was not free", level,
                   list_grant_index[level]);
          end
          if (32'(list_grant_index[level]) < NODE_DEPTH[level]) begin
            list_taken[level][list_grant_index[level]] = 1'b1;
          end
          list_used[level]++;
        end
        assert (32'(node_used[level]) == list_used[level])
        else begin
          list_failures <= list_failures + 1;
          $error("level %0d reports %0d nodes used, %0d granted and not returned", level,
                 node_used[level], list_used[level]);
        end
        if (list_return[level]) begin
          assert ((32'(list_return_index) < NODE_DEPTH[level]) &&
                  list_taken[level][list_return_index])
          else begin
            list_failures <= list_failures + 1;
            $error("free list of level %0d took back node %0d, which was free", level,
                   list_return_index);
          end
          if (32'(list_return_index) < NODE_DEPTH[level]) begin
            list_taken[level][list_return_index] = 1'b0;
          end
          list_used[level]--;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // The prefetch keeps up with requests, so a node request never waits
  assert property (@(posedge clk) disable iff (rst || !reset_seen) list_wait == '0)
  else begin
    property_failures++;
    $error("node request waited for the free list refill");
  end

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_alloc gr_alloc_chk u_alloc_chk (
    .clk              (clk),
    .rst              (&rst),
    .node_req         (alloc.node_req),
    .node_level       (alloc.node_level),
    .node_ack         (alloc.node_ack),
    .node_ok          (alloc.node_ok),
    .node_index       (alloc.node_index),
    .run_req          (alloc.run_req),
    .run_level        (alloc.run_level),
    .run_order        (alloc.run_order),
    .run_ack          (alloc.run_ack),
    .run_ok           (alloc.run_ok),
    .run_base         (alloc.run_base),
    .publish_req      (alloc.publish_req),
    .publish_grant    (alloc.publish_grant),
    .abort            (alloc.abort),
    .abort_done       (alloc.abort_done),
    .epoch            (epoch.epoch),
    .admit            (epoch.admit),
    .release_valid    (epoch.release_valid),
    .release_epoch    (epoch.release_epoch),
    .inflight         (csr.epoch_inflight),
    .oldest           (oldest_epoch),
    .tag_conflict     (u_limbo.tag_conflict),
    .reclaim_issue    (u_limbo.issue),
    .reclaim_tag      (u_limbo.batch_tag_q[u_limbo.batch_head_q]),
    .free_valid       (free_valid),
    .free_accept      (free_accept),
    .free_blk         (free_blk),
    .list_grant       (node_done & node_done_ok),
    .list_grant_index (node_done_index),
    .list_return      (node_free_valid & node_free_ready),
    .list_return_index(free_blk.addr[NODE_AW-1:0]),
    .list_wait        (node_alloc_valid & ~node_alloc_ready),
    .node_used        (csr.node_used)
);
