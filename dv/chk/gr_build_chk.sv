// Route rebuilder checker

module gr_build_chk
  import gr_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  init_done,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input cmd_t                  cmd_data,
    input logic                  cpl_valid,
    input logic                  cpl_ready,
    input cpl_t                  cpl_data,
    input logic [   LEVEL_W-1:0] wr_level,
    input logic                  node_en,
    input logic                  node_we,
    input logic [   NODE_AW-1:0] node_addr,
    input logic                  run_en,
    input logic                  run_we,
    input logic [RUN_ROW_AW-1:0] run_row,
    input logic [ RUN_BANKS-1:0] run_wmask,
    input logic                  publish_req,
    input logic                  publish_grant,
    input logic                  node_ack,
    input logic                  node_ok,
    input logic [   NODE_AW-1:0] node_index,
    input logic [   LEVEL_W-1:0] node_level,
    input logic                  run_ack,
    input logic                  run_ok,
    input logic [    RUN_AW-1:0] run_base,
    input logic [   LEVEL_W-1:0] run_level,
    input logic [   ORDER_W-1:0] run_order,
    input logic                  cover_write,
    input logic                  retire_valid,
    input logic                  retire_full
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

  logic         node_write;
  logic         run_write;
  logic         any_read;
  logic         cmd_accept;
  logic         cpl_accept;
  logic         dflt_cmd;
  logic   [1:0] outstanding;
  int           live_writes;
  longint       cycle;
  longint       dflt_update_cycle;
  longint       write_update;
  longint       last_update;
  logic         cpl_valid_q;
  bit           fresh_node       [longint];
  int           fresh_run        [longint];
  bit           covered_word     [longint];
  int           cover_writes;
  int           cmd_depth;

  assign node_write = node_en && node_we;
  assign run_write  = run_en && run_we;
  assign any_read   = (node_en && !node_we) || (run_en && !run_we);
  assign cmd_accept = cmd_valid && cmd_ready;
  assign cpl_accept = cpl_valid && cpl_ready;

  // Cycle in which the array takes a write presented now
  always_comb begin
    write_update = cycle;
    if (node_write) begin
      write_update = cycle + longint'(NODE_WR_LAT[wr_level]) - 1;
    end else if (run_write) begin
      write_update = cycle + longint'(RUN_WR_LAT[wr_level]) - 1;
    end
  end

  // Command and completion handshakes hold until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  // One completion per command
  a_cpl_owed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cpl_valid |-> outstanding == 2'd1);

  a_one_cmd :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_accept |-> outstanding == 2'd0);

  // Publish handshake
  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) publish_grant |-> publish_req);

  a_req_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) publish_req && !publish_grant |=> publish_req);

  // The replaced blocks of one copied path fit in the list
  a_retire_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) retire_valid |-> !retire_full);

  // No control read and write on one level in one cycle
  a_read_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(any_read && (node_write || run_write)));

  // Nothing is written before initialization
  a_write_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (node_write || run_write) |-> init_done);

  a_cmd_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_ready |-> init_done);

  // Track the command, the blocks it owns and its live writes
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    cpl_valid_q <= cpl_valid;
    if (rst || !reset_seen) begin
      outstanding <= '0;
      live_writes <= 0;
      last_update <= cycle;
      dflt_update_cycle <= cycle - longint'(DRAIN_CYCLES);
      fresh_node.delete();
      fresh_run.delete();
      covered_word.delete();
      cover_writes <= 0;
    end else begin
      if (cmd_accept) begin
        outstanding <= outstanding + 1'b1;
        live_writes <= 0;
        cover_writes <= 0;
        dflt_cmd <= (cmd_data.len == '0);
        cmd_depth <= (int'(cmd_data.len) - 1) / STRIDE;
        fresh_node.delete();
        fresh_run.delete();
        covered_word.delete();
      end else if (cpl_accept) begin
        outstanding <= outstanding - 1'b1;
      end
      // Associative arrays take blocking writes, and nothing reads them in this cycle.
      /* verilator lint_off BLKSEQ */
      if (node_ack && node_ok) begin
        fresh_node[(longint'(node_level)<<32)|longint'(node_index)] = 1'b1;
      end
      if (run_ack && run_ok) begin
        fresh_run[(longint'(run_level)<<32)|longint'(run_base)] = int'(run_order);
      end
      /* verilator lint_on BLKSEQ */
      // A completion waits for the array update of every write before it
      a_cpl_after_update :
      assert (!(cpl_valid && !cpl_valid_q) || cycle > last_update)
      else
        $error("completion %0d cycles before a write reaches its array", last_update - cycle + 1);
      if ((node_write || run_write) && write_update > last_update) begin
        last_update <= write_update;
      end
      // Every block of the shadow path is allocated before the first write in place
      a_alloc_before_cover :
      assert (!((node_ack || run_ack) && cover_writes != 0))
      else $error("allocation after a write in place");
      if ((node_write || run_write) && cover_write) begin
        cover_writes <= cover_writes + 1;
        check_cover_write();
      end else if (node_write || run_write) begin
        check_write();
      end
    end
  end

  // Writes in place go once to each covered word below the depth node
  task automatic check_cover_write();
    a_cover_level :
    assert (int'(wr_level) > cmd_depth)
    else $error("write in place at level %0d, depth %0d", wr_level, cmd_depth);
    a_cover_drain :
    assert (cycle - dflt_update_cycle >= longint'(DRAIN_CYCLES))
    else
      $error("write in place %0d cycles after a default write reached its array",
             cycle - dflt_update_cycle);
    a_cover_not_fresh :
    assert (!(node_write && fresh_node.exists((longint'(wr_level) << 32) | longint'(node_addr))))
    else $error("write in place to a node of this command");
    if (node_write) begin
      longint key;
      key = (longint'(1) << 40) | (longint'(wr_level) << 32) | longint'(node_addr);
      a_cover_once_node :
      assert (!covered_word.exists(key))
      else $error("node %0d of level %0d written twice in place", node_addr, wr_level);
      covered_word[key] = 1'b1;
    end
    if (run_write) begin
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        if (run_wmask[bank]) begin
          longint key;
          key = (longint'(wr_level) << 32) | (longint'(run_row) * RUN_BANKS + longint'(bank));
          a_cover_once_run :
          assert (!covered_word.exists(key))
          else $error("run word %0d of level %0d written twice in place", key & 32'hFFFF_FFFF,
                      wr_level);
          covered_word[key] = 1'b1;
        end
      end
    end
  endtask

  // Classify a write as fresh or live
  task automatic check_write();
    bit fresh;
    fresh = 1'b0;
    if (node_write && wr_level != '0) begin
      fresh = fresh_node.exists((longint'(wr_level) << 32) | longint'(node_addr));
    end
    if (run_write) begin
      fresh = 1'b1;
      for (int bank = 0; bank < RUN_BANKS; bank++) begin
        if (run_wmask[bank]) begin
          longint addr;
          bit in_block;
          addr = longint'(run_row) * RUN_BANKS + longint'(bank);
          in_block = 1'b0;
          foreach (fresh_run[key]) begin
            if ((key >> 32) == longint'(wr_level) && addr >= (key & 64'hFFFF_FFFF) &&
                addr < (key & 64'hFFFF_FFFF) + (longint'(1) << fresh_run[key])) begin
              in_block = 1'b1;
            end
          end
          fresh = fresh && in_block;
        end
      end
    end
    if (!fresh) begin
      live_writes <= live_writes + 1;
      a_one_live_write :
      assert (live_writes == 0)
      else $error("second write to live memory in one command");
      if (dflt_cmd) begin
        dflt_update_cycle <= write_update;
        a_default_root :
        assert (node_write && wr_level == '0)
        else $error("default command wrote outside the root table");
      end else begin
        a_publish_grant :
        assert (publish_req && publish_grant)
        else $error("live write outside the publish grant cycle");
        a_publish_update :
        assert (cycle > last_update)
        else $error("publish %0d cycles before an earlier write reaches its array",
                    last_update - cycle + 1);
        a_default_drain :
        assert (cycle - dflt_update_cycle >= longint'(DRAIN_CYCLES))
        else
          $error("publish %0d cycles after a default write reached its array",
                 cycle - dflt_update_cycle);
      end
    end
  endtask

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_build gr_build_chk u_chk (
    .clk          (clk),
    .rst          (&rst),
    .init_done    (csr.init_done),
    .cmd_valid    (cmd.cmd_valid),
    .cmd_ready    (cmd.cmd_ready),
    .cmd_data     (cmd.cmd_data),
    .cpl_valid    (cmd.cpl_valid),
    .cpl_ready    (cmd.cpl_ready),
    .cpl_data     (cmd.cpl_data),
    .wr_level     (drv_level),
    .node_en      (drv_node_en),
    .node_we      (drv_node_we),
    .node_addr    (drv_node_addr),
    .run_en       (drv_run_en),
    .run_we       (drv_run_we),
    .run_row      (drv_run_row),
    .run_wmask    (drv_run_wmask),
    .publish_req  (alloc.publish_req),
    .publish_grant(alloc.publish_grant),
    .node_ack     (alloc.node_ack),
    .node_ok      (alloc.node_ok),
    .node_index   (alloc.node_index),
    .node_level   (alloc.node_level),
    .run_ack      (alloc.run_ack),
    .run_ok       (alloc.run_ok),
    .run_base     (alloc.run_base),
    .run_level    (alloc.run_level),
    .run_order    (alloc.run_order),
    .cover_write  (state == ST_COVER_WRITE),
    .retire_valid (alloc.retire_valid),
    .retire_full  (alloc.retire_full)
);
