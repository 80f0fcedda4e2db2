// ACL rule engine checker

module gr_aclupd_chk
  import gr_pkg::*;
#(
    parameter int unsigned LOC_W = 19
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 cmd_valid,
    input logic                                 cmd_ready,
    input cmd_t                                 cmd_data,
    input logic                                 cpl_valid,
    input logic                                 cpl_ready,
    input cpl_t                                 cpl_data,
    input logic                                 init_done,
    input logic                                 committed_gen,
    input logic [$clog2(ACL_STAGE_DEPTH+1)-1:0] staged,
    input logic [                          1:0] ctl_rd_en,
    input logic                                 ctl_wr_en,
    input logic                                 dir_rd_en,
    input logic                                 dir_wr_en,
    input logic                                 move_valid,
    input logic                                 move_src_valid,
    input logic [                    LOC_W-1:0] move_src,
    input logic [                    LOC_W-1:0] move_dst,
    input logic                                 move_dst_occupied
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

  // Give each staged or moved write the bucket latency beyond the shipped 3
  // cycles, so that the command bounds also hold in the unit runs at other
  // latencies. The other bound is that of a commit or discard.
  localparam int unsigned EXTRA_CYCLES = (ACL_WR_LAT > 3) ? ACL_STAGE_DEPTH * (ACL_WR_LAT - 3) : 0;
  localparam int unsigned INSERT_CYCLES = 1200 + EXTRA_CYCLES;
  localparam int unsigned OTHER_CYCLES = 330 + EXTRA_CYCLES;
  localparam int unsigned AGE_W = $clog2(INSERT_CYCLES + 2);
  localparam int unsigned SLOT_ID_W = LOC_W - ACL_TABLE_W;
  localparam int unsigned BUCKET_SLOTS = 2 * ACL_BUCKETS * ACL_SLOTS;
  localparam int unsigned TABLE_SLOTS = BUCKET_SLOTS + ACL_STASH;
  localparam int unsigned NUMBER_W = $clog2(TABLE_SLOTS);
  localparam int unsigned MOVE_W = $clog2(ACL_MAX_MOVES + 2);
  localparam int unsigned WAIT_W = $clog2(ACL_WR_LAT + 1);
  localparam bit WRITE_SPANS = ACL_WR_LAT > 1;

  logic                      outstanding;
  logic    [      TAG_W-1:0] outstanding_tag;
  opcode_e                   outstanding_opcode;
  logic    [      AGE_W-1:0] age;
  logic    [TABLE_SLOTS-1:0] written;
  logic    [TABLE_SLOTS-1:0] vacated;
  logic    [   NUMBER_W-1:0] src_number;
  logic    [   NUMBER_W-1:0] dst_number;
  logic    [     MOVE_W-1:0] moves;
  logic    [  SLOT_ID_W-1:0] src_id;
  logic    [  SLOT_ID_W-1:0] dst_id;
  logic    [ACL_TABLE_W-1:0] src_table;
  logic    [ACL_TABLE_W-1:0] dst_table;
  logic    [     WAIT_W-1:0] write_wait;
  logic                      landed;
  logic                      landed_q;
  logic                      gen_q;
  logic                      reset_q;

  assign {src_table, src_id} = move_src;
  assign {dst_table, dst_id} = move_dst;
  assign src_number = slot_number(src_id);
  assign dst_number = slot_number(dst_id);

  // Number a slot of a table, bucket slots first, then the stash
  function automatic logic [NUMBER_W-1:0] slot_number(input logic [SLOT_ID_W-1:0] id);
    localparam int unsigned INDEX_W = SLOT_ID_W - 2 - ACL_BUCKET_AW;
    logic in_stash;
    logic way;
    logic [ACL_BUCKET_AW-1:0] bucket;
    logic [INDEX_W-1:0] index;
    {in_stash, way, bucket, index} = id;
    if (in_stash) begin
      return NUMBER_W'(BUCKET_SLOTS + int'(index));
    end
    return NUMBER_W'((int'(way) * ACL_BUCKETS + int'(bucket)) * ACL_SLOTS + int'(index));
  endfunction

  // Track the command in flight
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      outstanding <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        outstanding <= 1'b0;
      end
      if (cmd_valid && cmd_ready) begin
        outstanding <= 1'b1;
        outstanding_tag <= cmd_data.tag;
        outstanding_opcode <= cmd_data.opcode;
      end
    end
  end

  // Age the command until its completion is offered
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      age <= '0;
    end else if (outstanding && !cpl_valid && age != AGE_W'(INSERT_CYCLES + 1)) begin
      age <= age + 1'b1;
    end
  end

  // Record the slots that the executed path wrote and vacated
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      written <= '0;
      vacated <= '0;
      moves   <= '0;
    end else if (move_valid) begin
      written[dst_number] <= 1'b1;
      if (move_src_valid) begin
        vacated[src_number] <= 1'b1;
        moves <= moves + 1'b1;
      end
    end
  end

  // Count the cycles until the last bucket write lands
  // A write presented in cycle t lands at the end of cycle t + ACL_WR_LAT - 1.
  always_ff @(posedge clk) begin
    if (rst || !reset_seen) begin
      write_wait <= '0;
    end else if (ctl_wr_en) begin
      write_wait <= WAIT_W'(ACL_WR_LAT - 1);
    end else if (write_wait != '0) begin
      write_wait <= write_wait - 1'b1;
    end
  end

  assign landed = write_wait <= WAIT_W'(1) && !(WRITE_SPANS && ctl_wr_en);

  always_ff @(posedge clk) begin
    landed_q <= landed;
    gen_q <= committed_gen;
    reset_q <= rst;
  end

  // No transfer in reset
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !cmd_ready && !cpl_valid);

  // Command handshake
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  a_cmd_after_sweep :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !init_done |-> !cmd_ready);

  a_cmd_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_ready |-> !outstanding);

  // One completion per command
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  a_cpl_has_command :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cpl_valid |-> outstanding);

  a_cpl_matches_command :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid |-> cpl_data.tag == outstanding_tag && cpl_data.opcode == outstanding_opcode);

  a_cpl_fields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cpl_valid |-> cpl_data.level == '0 && cpl_data.data == '0 && cpl_data.reserved == '0);

  a_insert_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      outstanding && outstanding_opcode == OP_ACL_INSERT |-> age < AGE_W'(INSERT_CYCLES));

  a_other_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      outstanding && outstanding_opcode != OP_ACL_INSERT |-> age < AGE_W'(OTHER_CYCLES));

  // Bucket writes land before the completion, the next command and the generation flip
  a_cpl_after_writes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cpl_valid |-> landed);

  a_cmd_after_writes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_ready |-> write_wait == '0);

  a_flip_after_writes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !reset_q && committed_gen != gen_q |-> landed_q);

  // Single-port RAMs
  a_ctl_single_port :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(ctl_wr_en && ctl_rd_en != '0));

  a_dir_single_port :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(dir_wr_en && dir_rd_en));

  // Staged list bound
  a_staged_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 32'(staged) <= ACL_STAGE_DEPTH);

  // Executed path
  a_path_slot_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) move_valid |-> !written[dst_number]);

  a_path_new_place_first :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      move_valid && move_dst_occupied |-> vacated[dst_number]);

  a_path_one_table :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      move_valid && move_src_valid |-> src_table == dst_table);

  a_path_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      move_valid && move_src_valid |-> moves < MOVE_W'(ACL_MAX_MOVES));

endmodule

// Pass the AND of the unit's reset copies, so that a random power-up value of
// one copy does not start the checks.
bind gr_aclupd gr_aclupd_chk #(
    .LOC_W(LOC_W)
) u_aclupd_chk (
    .clk              (clk),
    .rst              (&rst),
    .cmd_valid        (cmd.cmd_valid),
    .cmd_ready        (cmd.cmd_ready),
    .cmd_data         (cmd.cmd_data),
    .cpl_valid        (cmd.cpl_valid),
    .cpl_ready        (cmd.cpl_ready),
    .cpl_data         (cmd.cpl_data),
    .init_done        (csr.acl_init_done),
    .committed_gen    (csr.acl_committed_gen),
    .staged           (csr.acl_staged),
    .ctl_rd_en        (request.ctl_rd_en),
    .ctl_wr_en        (wr_en),
    .dir_rd_en        (request.dir_rd_en),
    .dir_wr_en        (request.dir_wr_en),
    .move_valid       (move_valid),
    .move_src_valid   (move_src_valid),
    .move_src         (src_location),
    .move_dst         (dest_q),
    .move_dst_occupied(move_dst_occupied)
);
