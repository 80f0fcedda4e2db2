// Key intake testbench

module tb_gr_lkfe;
  import gr_pkg::*;

  bit running = 1'b1;

  localparam int unsigned SEED = 32'h1f0c_a7e5;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned IDLE_LIMIT = 5_000;
  localparam int unsigned HASH_W = 16 + 8 + 2 * ADDR_W + 2 * KEY_PORT_W + 8;

  typedef struct {
    key_t        key;
    int unsigned cycle;
  } sent_t;

  // Stimulus starts from a known value and the clocked process moves it on
  /* verilator lint_off PROCASSINIT */
  logic               clk;
  logic               rst;
  logic [  LANES-1:0] key_tvalid = '0;
  logic [  LANES-1:0] key_tready;
  key_t [  LANES-1:0] key_tdata = '0;
  logic [  LANES-1:0] credit_pulse = '0;
  logic               init_done;
  logic [       31:0] hash_seed;
  logic [        4:0] hash_rotate;
  logic [EPOCH_W-1:0] epoch_value = '0;
  /* verilator lint_on PROCASSINIT */

  gr_csr_if csr_if ();
  gr_acl_key_if acl_key_if ();
  gr_epoch_if epoch_if ();
  gr_credit_if credit_if ();
  gr_lookup_if out0_if ();
  gr_lookup_if out1_if ();

  // Unused configuration and status of the shared interface
  assign csr_if.init_done       = init_done;
  assign csr_if.hash_seed       = hash_seed;
  assign csr_if.hash_rotate     = hash_rotate;
  assign csr_if.pool_init_done  = 1'b0;
  assign csr_if.nhop_init_done  = 1'b0;
  assign csr_if.alloc_init_done = 1'b0;
  assign csr_if.node_used       = '0;
  assign csr_if.run_used        = '0;
  assign csr_if.limbo_used      = '0;
  assign csr_if.epoch_inflight  = '0;
  assign epoch_if.epoch         = epoch_value;
  assign epoch_if.release_valid = '0;
  assign epoch_if.release_epoch = '0;
  assign credit_if.credit       = credit_pulse;

  gr_lkfe dut (
      .clk        (clk),
      .rst        (rst),
      .key0_tvalid(key_tvalid[0]),
      .key0_tready(key_tready[0]),
      .key0_tdata (key_tdata[0]),
      .key1_tvalid(key_tvalid[1]),
      .key1_tready(key_tready[1]),
      .key1_tdata (key_tdata[1]),
      .csr        (csr_if.lkfe),
      .epoch      (epoch_if.lkfe),
      .credit     (credit_if.lkfe),
      .out0       (out0_if.src),
      .out1       (out1_if.src),
      .acl_key    (acl_key_if.lkfe)
  );

  // Scoreboard state
  /* verilator lint_off PROCASSINIT */
  int unsigned        cycle = 0;
  /* verilator lint_on PROCASSINIT */
  int unsigned        last_progress;
  int unsigned        passed;
  int unsigned        failed;
  sent_t              pending                  [LANES] [$];
  int                 model_credit             [LANES];
  int unsigned        held                     [LANES];
  int unsigned        sent_count               [LANES];
  int unsigned        seen_count               [LANES];
  int unsigned        dropped_count            [LANES];
  int unsigned        offer_percent;
  int unsigned        drain_percent;
  bit                 check_latency;
  bit                 stall_sink;
  logic        [31:0] crc_table                [  256];
  string              check_text = "123456789";

  // Stimulus knobs and traffic
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Byte-wise CRC model, table driven, MSB first
  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      logic [31:0] entry;
      entry = 32'(value) << 24;
      for (int step = 0; step < 8; step++) begin
        entry = entry[31] ? ((entry << 1) ^ 32'h04C11DB7) : (entry << 1);
      end
      crc_table[value] = entry;
    end
  endfunction

  function automatic logic [31:0] crc_bytes(input logic [31:0] seed, input logic [HASH_W-1:0] data);
    logic [31:0] crc;
    crc = seed;
    for (int index = HASH_W / 8 - 1; index >= 0; index--) begin
      crc = (crc << 8) ^ crc_table[crc[31:24]^data[index*8+:8]];
    end
    return crc;
  endfunction

  // Only the hashed fields of the key are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BUCKET_W-1:0] model_bucket(input key_t key, input logic [31:0] seed,
                                                       input logic [4:0] rotate);
    logic [HASH_W-1:0] data;
    logic [31:0] crc;
    logic [31:0] rotated;
    data = {
      16'(key.vrf), 8'(key.family), key.dst, key.src, key.src_port, key.dst_port, key.protocol
    };
    crc = crc_bytes(seed, data);
    rotated = (rotate == 0) ? crc : ((crc >> rotate) | (crc << (32 - rotate)));
    return rotated[BUCKET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic key_t random_key();
    logic [KEY_W-1:0] bits;
    for (int word = 0; word < (KEY_W + 31) / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return key_t'(bits);
  endfunction

  // Clock, stopped at the end so that the run finishes on the verdict line
  initial begin
    clk = 1'b0;
    while (running) #1 clk = ~clk;
  end

  // Check every token against the next key of its lane
  task automatic check_token(input int lane, input lookup_t token);
    sent_t sent;
    if (pending[lane].size() == 0) begin
      check(1'b0, $sformatf("lane %0d token without a key", lane));
      return;
    end
    sent = pending[lane].pop_front();
    seen_count[lane]++;
    check(model_credit[lane] > 0, $sformatf("lane %0d token without credit", lane));
    check(
        token.dst == sent.key.dst && token.vrf == sent.key.vrf &&
          token.family == sent.key.family && token.prio == sent.key.prio,
        $sformatf("lane %0d key fields, serial %0d", lane, seen_count[lane]));
    check(token.bucket == model_bucket(sent.key, hash_seed, hash_rotate), $sformatf(
          "lane %0d bucket %0h, expected %0h",
          lane,
          token.bucket,
          model_bucket(
              sent.key, hash_seed, hash_rotate
          )
          ));
    check(token.epoch == epoch_value, $sformatf("lane %0d epoch", lane));
    check(!token.done && token.run == '0 && !token.dflt_valid && token.dflt_target == '0, $sformatf(
          "lane %0d walk state", lane));
    if (check_latency) begin
      check(cycle == sent.cycle + INTAKE_CYCLES, $sformatf(
            "lane %0d latency %0d", lane, cycle - sent.cycle));
    end
  endtask

  // Sample the ports and drive the next cycle
  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      for (int lane = 0; lane < LANES; lane++) begin
        logic    valid;
        lookup_t token;
        valid = (lane == 0) ? out0_if.valid : out1_if.valid;
        token = (lane == 0) ? out0_if.token : out1_if.token;

        if (rst) begin
          check(!key_tready[lane] && !valid, $sformatf("lane %0d active in reset", lane));
          dropped_count[lane] += pending[lane].size();
          pending[lane].delete();
          model_credit[lane] = RESULT_QUEUE_DEPTH;
          held[lane] = 0;
          credit_pulse[lane] <= 1'b0;
        end else begin
          if (key_tready[lane] && !init_done) begin
            check(1'b0, $sformatf("lane %0d ready before init", lane));
          end
          check(epoch_if.admit[lane] == valid, $sformatf("lane %0d admit", lane));

          // Intake must admit whenever it holds a key and a credit
          if (!valid && model_credit[lane] > 0 && pending[lane].size() != 0 &&
              pending[lane][0].cycle < cycle) begin
            check(1'b0, $sformatf("lane %0d idle with a key and credit", lane));
          end
          if (valid) begin
            check_token(lane, token);
            model_credit[lane]--;
            held[lane]++;
            last_progress = cycle;
          end
          if (credit_pulse[lane]) begin
            model_credit[lane]++;
          end

          // Return credits as the result sink drains
          if (held[lane] != 0 && !stall_sink && $urandom_range(99) < drain_percent) begin
            credit_pulse[lane] <= 1'b1;
            held[lane]--;
          end else begin
            credit_pulse[lane] <= 1'b0;
          end
        end

        // Key source
        if (key_tvalid[lane] && key_tready[lane]) begin
          pending[lane].push_back('{key: key_tdata[lane], cycle: cycle});
          sent_count[lane]++;
          key_tvalid[lane] <= 1'b0;
          if ($urandom_range(99) < offer_percent) begin
            key_tvalid[lane] <= 1'b1;
            key_tdata[lane]  <= random_key();
          end
        end else if (!key_tvalid[lane] && $urandom_range(99) < offer_percent) begin
          key_tvalid[lane] <= 1'b1;
          key_tdata[lane]  <= random_key();
        end
      end

      // Move the epoch now and then
      if ($urandom_range(99) < 5) begin
        epoch_value <= epoch_value + 1'b1;
      end
      if (cycle > WATCHDOG_CYCLES || cycle > last_progress + IDLE_LIMIT) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Hold reset, then raise init_done after a sweep-like delay
  task automatic apply_reset(input int unsigned reset_cycles, input int unsigned init_cycles,
                             input bit keep_init);
    @(posedge clk);
    rst <= 1'b1;
    if (!keep_init) begin
      init_done <= 1'b0;
    end
    wait_cycles(reset_cycles);
    rst <= 1'b0;
    wait_cycles(init_cycles);
    init_done <= 1'b1;
  endtask

  task automatic drain_all();
    offer_percent = 0;
    stall_sink = 1'b0;
    drain_percent = 100;
    wait (!key_tvalid[0] && !key_tvalid[1]);
    wait_cycles(20);
    for (int lane = 0; lane < LANES; lane++) begin
      check(pending[lane].size() == 0, $sformatf("lane %0d keys left in intake", lane));
      // Keys still in the intake at a reset are discarded
      check(sent_count[lane] == seen_count[lane] + dropped_count[lane], $sformatf(
            "lane %0d sent %0d, seen %0d, dropped %0d",
            lane,
            sent_count[lane],
            seen_count[lane],
            dropped_count[lane]
            ));
      $display("lane %0d: %0d keys sent, %0d tokens seen, %0d dropped by reset", lane,
               sent_count[lane], seen_count[lane], dropped_count[lane]);
    end
  endtask

  initial begin
    logic [31:0] check_crc;
    void'($urandom(SEED));
    build_crc_table();
    last_progress = 0;
    passed = 0;
    failed = 0;
    rst = 1'b1;
    init_done = 1'b0;
    hash_seed = 32'hffff_ffff;
    hash_rotate = 5'd0;
    offer_percent = 0;
    drain_percent = 100;
    stall_sink = 1'b0;
    check_latency = 1'b0;

    // Check the model against the CRC-32/MPEG-2 check value
    check_crc = 32'hffff_ffff;
    for (int index = 0; index < check_text.len(); index++) begin
      check_crc = (check_crc << 8) ^ crc_table[check_crc[31:24]^check_text[index]];
    end
    check(check_crc == 32'h0376_e6e7, "CRC model check value");

    // Reset with a key offered in the first cycle after it
    $display("phase 1: reset and initialization");
    offer_percent = 100;
    wait_cycles(4);
    rst <= 1'b0;
    wait_cycles(30);
    check(key_tvalid == '1 && sent_count[0] == 0 && sent_count[1] == 0, "no key before init");
    init_done <= 1'b1;
    wait_cycles(5);

    // Full rate with prompt credits, exact intake latency
    $display("phase 2: full rate, exact latency");
    check_latency = 1'b1;
    offer_percent = 100;
    drain_percent = 100;
    wait_cycles(3000);
    drain_all();

    // Random offers, seeds and rotations
    $display("phase 3: random offers and hash settings");
    check_latency = 1'b0;
    for (int round = 0; round < 8; round++) begin
      hash_seed   <= $urandom;
      hash_rotate <= (round == 0) ? 5'd31 : 5'($urandom);
      offer_percent = 30 + 10 * round;
      drain_percent = 60;
      wait_cycles(1000);
    end
    drain_all();

    // Credit backpressure with long sink stalls
    $display("phase 4: credit backpressure");
    for (int round = 0; round < 6; round++) begin
      offer_percent = 90;
      drain_percent = 20 + 15 * round;
      stall_sink = 1'b1;
      wait_cycles(1500);
      for (int lane = 0; lane < LANES; lane++) begin
        check(model_credit[lane] == 0, $sformatf("lane %0d credits not exhausted", lane));
        check(!key_tready[lane] || pending[lane].size() < 3, $sformatf(
              "lane %0d kept accepting", lane));
      end
      stall_sink = 1'b0;
      last_progress = cycle;
      wait_cycles(1500);
    end
    drain_all();

    // Reset in mid-traffic, with and without init_done dropping
    $display("phase 5: reset under traffic");
    for (int round = 0; round < 4; round++) begin
      offer_percent = 80;
      drain_percent = 50;
      stall_sink = (round == 1);
      wait_cycles(300 + 100 * round);
      apply_reset(1 + round, (round % 2 == 0) ? 40 : 0, round % 2 == 1);
      last_progress = cycle;
      wait_cycles(800);
      stall_sink = 1'b0;
      wait_cycles(400);
    end
    drain_all();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    running = 1'b0;
  end


endmodule
