// Lookup order proof

module gr_order_harness
  import gr_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   init_done,
    input logic      [      31:0]                 hash_seed,
    input logic      [       4:0]                 hash_rotate,
    input logic      [ LANES-1:0]                 key_tvalid,
    input key_t      [ LANES-1:0]                 key_tdata,
    input logic      [ LANES-1:0]                 res_tready,
    input logic                                   epoch_advance,
    input logic      [LEVELS-1:0]                 pool_node_en,
    input logic      [LEVELS-1:0]                 pool_node_we,
    input logic      [LEVELS-1:0][   NODE_AW-1:0] pool_node_addr,
    input node_t     [LEVELS-1:0]                 pool_node_wdata,
    input root_ext_t [LEVELS-1:0]                 pool_root_wdata,
    input logic      [LEVELS-1:0]                 pool_run_en,
    input logic      [LEVELS-1:0]                 pool_run_we,
    input logic      [LEVELS-1:0][RUN_ROW_AW-1:0] pool_run_row,
    input logic      [LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wmask,
    input run_t      [LEVELS-1:0][ RUN_BANKS-1:0] pool_run_wdata,
    input logic                                   nhop_cmd_valid,
    input cmd_t                                   nhop_cmd_data,
    input logic                                   nhop_cpl_ready,
    input logic                                   watch_pick
);

  localparam int unsigned STAGES = 4 + WALK_CYCLES;
  localparam int unsigned DEPTH = RESULT_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PROBE_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_W = PROBE_W + 1;

  logic                  started = 1'b0;
  logic    [  LANES-1:0] key_tready;
  logic    [  LANES-1:0] res_tvalid;
  result_t [  LANES-1:0] res_tdata;
  logic    [EPOCH_W-1:0] epoch;

  // Probed state of the lane
  logic    [ STAGES-1:0] stage_valid;
  logic    [ STAGES-1:0] stage_bit;
  logic                  main_valid;
  logic                  skid_valid;
  logic                  main_bit;
  logic                  skid_bit;
  logic    [PROBE_W-1:0] credits;
  logic                  admit;
  logic                  enqueue;
  logic                  ram_write;
  logic    [PROBE_W-1:0] occupancy;
  logic    [PROBE_W-1:0] ram_count;
  logic    [        1:0] head_count;
  logic                  read_pending;
  logic    [  PTR_W-1:0] read_ptr;
  logic    [  PTR_W-1:0] write_ptr;
  result_t [        1:0] head_data;
  result_t               ram_rdata;
  logic    [  PTR_W-1:0] ram_addr;
  result_t               ram_word;
  logic    [COUNT_W-1:0] in_flight_q;
  logic    [COUNT_W-1:0] stage_count;

  localparam int unsigned AGE_W = $clog2(LATENCY + 2);

  logic               key_hold_q;
  key_t               key_held_q;
  logic               key_fire;
  logic               res_fire;
  logic               watch_start;
  logic               watched_bit_q;
  logic [COUNT_W-1:0] outstanding_q;
  logic [COUNT_W-1:0] ahead;
  logic               watch_taken_q;
  logic               watch_pending_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               watched_alone_q;
  logic [  AGE_W-1:0] age_q;
  logic [COUNT_W-1:0] watched_index;
  logic               watched_in_queue;
  logic               watched_in_stage;
  logic               watched_in_skid;
  logic               stage_ok;
  logic               watched_was_in_ram_q;
  logic [ STAGES-1:0] older_stages;

  gr_lookup_path #(
      .PROBE_LANE(LANE)
  ) u_path (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .hash_seed         (hash_seed),
      .hash_rotate       (hash_rotate),
      .key_tvalid        (key_tvalid),
      .key_tready        (key_tready),
      .key_tdata         (key_tdata),
      .res_tvalid        (res_tvalid),
      .res_tready        (res_tready),
      .res_tdata         (res_tdata),
      .epoch_advance     (epoch_advance),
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
      .nhop_cmd_valid    (nhop_cmd_valid),
      .nhop_cmd_ready    (),
      .nhop_cmd_data     (nhop_cmd_data),
      .nhop_cpl_valid    (),
      .nhop_cpl_ready    (nhop_cpl_ready),
      .probe_stage_valid (stage_valid),
      .probe_stage_bit   (stage_bit),
      .probe_main_valid  (main_valid),
      .probe_skid_valid  (skid_valid),
      .probe_main_bit    (main_bit),
      .probe_skid_bit    (skid_bit),
      .probe_credits     (credits),
      .probe_admit       (admit),
      .probe_enqueue     (enqueue),
      .probe_ram_write   (ram_write),
      .probe_occupancy   (occupancy),
      .probe_ram_count   (ram_count),
      .probe_head_count  (head_count),
      .probe_read_pending(read_pending),
      .probe_read_ptr    (read_ptr),
      .probe_write_ptr   (write_ptr),
      .probe_head_data   (head_data),
      .probe_ram_rdata   (ram_rdata),
      .probe_ram_addr    (ram_addr),
      .probe_ram_word    (ram_word),
      .probe_tag_valid   (),
      .probe_tag         (),
      .probe_inflight    ()
  );

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Count tokens between admission and the queue
  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(admit) - COUNT_W'(enqueue);
    end
  end

  always_comb begin
    stage_count = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_count = stage_count + COUNT_W'(stage_valid[stage]);
    end
  end

  // Hold an offered key until it is taken
  always_ff @(posedge clk) begin
    key_hold_q <= key_tvalid[LANE] && !key_tready[LANE] && !rst;
    key_held_q <= key_tdata[LANE];
  end

  always_comb begin
    if (started && key_hold_q && !rst) begin
      assume (key_tvalid[LANE] && (key_tdata[LANE] == key_held_q));
    end
  end

  // Watch one freely chosen key and its priority bit, which the result
  // returns as its traffic class
  assign key_fire    = key_tvalid[LANE] && key_tready[LANE];
  assign res_fire    = res_tvalid[LANE] && res_tready[LANE];
  assign watch_start = key_fire && watch_pick && !watch_taken_q;

  // Count results owed and those ahead of the watched key
  assign ahead       = outstanding_q - COUNT_W'(res_fire);

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_q   <= '0;
      watch_taken_q   <= 1'b0;
      watch_pending_q <= 1'b0;
      ahead_q         <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(key_fire) - COUNT_W'(res_fire);
      if (watch_start) begin
        watched_bit_q   <= key_tdata[LANE].prio[0];
        watch_taken_q   <= 1'b1;
        watch_pending_q <= 1'b1;
        ahead_q         <= ahead;
      end else if (watch_pending_q && res_fire) begin
        if (ahead_q == '0) begin
          watch_pending_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Mark the stages older than a watched key that found the lane empty
  assign older_stages = (STAGES'(1) << (STAGES + 1 - age_q)) - 1'b1;

  // Age a watched key that found the lane empty
  always_ff @(posedge clk) begin
    if (watch_start) begin
      watched_alone_q <= (ahead == '0);
      age_q           <= AGE_W'(1);
    end else if (age_q != AGE_W'(LATENCY + 1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Check order, loss and duplication
  always_comb begin
    if (started && !rst) begin
      result_has_key : assert (!res_tvalid[LANE] || (outstanding_q != '0));
      if (res_fire && watch_pending_q && (ahead_q == '0)) begin
        watched_in_turn : assert (res_tdata[LANE].tclass[0] == watched_bit_q);
      end
      if (watch_pending_q && watched_alone_q && (age_q < AGE_W'(LATENCY))) begin
        watched_not_early : assert (!res_tvalid[LANE]);
      end
      if (watch_pending_q && watched_alone_q && (age_q == AGE_W'(LATENCY))) begin
        watched_on_time : assert (res_tvalid[LANE]);
      end
    end
  end

  // Locate the watched key: queue, stages or intake
  assign watched_in_queue = watch_pending_q && (ahead_q < COUNT_W'(occupancy));
  assign watched_in_stage = watch_pending_q && (ahead_q >= COUNT_W'(occupancy)) &&
                            (ahead_q < COUNT_W'(occupancy) + in_flight_q);
  assign watched_in_skid = watch_pending_q && (ahead_q >= COUNT_W'(occupancy) + in_flight_q);
  assign watched_index = ahead_q - COUNT_W'(head_count) - COUNT_W'(read_pending);
  assign ram_addr = read_ptr + PTR_W'(watched_index);

  always_comb begin
    logic [COUNT_W-1:0] older;
    older    = '0;
    stage_ok = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage]) begin
        if (older == ahead_q - COUNT_W'(occupancy)) begin
          stage_ok = (stage_bit[stage] == watched_bit_q);
        end
        older = older + 1'b1;
      end
    end
  end

  // Strengthen the induction with the bookkeeping of the path
  always_comb begin
    if (started && !rst) begin
      skid_ordered : assert (!skid_valid || main_valid);
      stages_counted : assert (in_flight_q == stage_count);
      credits_balanced :
      assert ((COUNT_W'(credits) + in_flight_q + COUNT_W'(occupancy)) == COUNT_W'(DEPTH));
      head_bounded : assert ((COUNT_W'(head_count) + COUNT_W'(read_pending)) <= COUNT_W'(2));
      ram_bounded : assert (ram_count <= PROBE_W'(DEPTH));
      ram_pointers : assert (write_ptr == read_ptr + PTR_W'(ram_count));
      keys_accounted :
      assert (outstanding_q == COUNT_W'(main_valid) + COUNT_W'(skid_valid) +
                                                in_flight_q + COUNT_W'(occupancy));
      watched_owed : assert (!watch_pending_q || (ahead_q < outstanding_q));
      if (watched_in_queue && (ahead_q < COUNT_W'(head_count))) begin
        watched_in_head : assert (head_data[ahead_q[0]].tclass[0] == watched_bit_q);
      end
      if (watched_in_queue && read_pending && (ahead_q == COUNT_W'(head_count))) begin
        watched_in_read : assert (ram_rdata.tclass[0] == watched_bit_q);
      end
      if (watched_in_queue && (ahead_q >= COUNT_W'(head_count) + COUNT_W'(read_pending))) begin
        watched_in_ram : assert (ram_word.tclass[0] == watched_bit_q);
      end
      if (watched_in_stage) begin
        watched_in_stages : assert (stage_ok);
      end
      if (watched_in_skid && (ahead_q == COUNT_W'(occupancy) + in_flight_q)) begin
        watched_in_main : assert (main_valid && (main_bit == watched_bit_q));
      end
      if (watched_in_skid && (ahead_q != COUNT_W'(occupancy) + in_flight_q)) begin
        watched_in_spare : assert (skid_valid && (skid_bit == watched_bit_q));
      end
      if (watch_pending_q) begin
        age_in_range : assert ((age_q != '0) && (age_q <= AGE_W'(LATENCY + 1)));
      end
      if (watch_pending_q && watched_alone_q) begin
        alone_stays_first : assert (ahead_q == '0);
      end
      if (watch_pending_q && watched_alone_q && (age_q == AGE_W'(1))) begin
        alone_admitted : assert (main_valid && (in_flight_q == '0) && (occupancy == '0));
      end
      if (watch_pending_q && watched_alone_q && (age_q > AGE_W'(1)) &&
          (age_q < AGE_W'(LATENCY))) begin
        alone_in_stage :
        assert (stage_valid[STAGES+1-age_q] && (occupancy == '0) &&
                                 ((stage_valid & older_stages) == '0));
      end
    end
  end

`ifdef GR_COVER
  // Show that the watched key can wait in the queue RAM and still return
  always_ff @(posedge clk) begin
    if (rst || watch_start) begin
      watched_was_in_ram_q <= 1'b0;
    end else if (watched_in_queue &&
                 (ahead_q >= COUNT_W'(head_count) + COUNT_W'(read_pending))) begin
      watched_was_in_ram_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      returned_on_time : cover (res_fire && watch_pending_q && watched_alone_q);
      returned_after_ram :
      cover (res_fire && watch_pending_q && (ahead_q == '0) && watched_was_in_ram_q);
    end
  end
`endif

endmodule
