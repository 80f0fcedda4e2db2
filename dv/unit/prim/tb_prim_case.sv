// FIFO and skid buffer case

module tb_prim_case #(
    parameter string NAME = "fifo",
    parameter bit SKID = 1'b0,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CYCLES = 16384
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WORD_PARTS = (WIDTH + 31) / 32;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned STREAM_CYCLES = 32;
  localparam int unsigned FILL_CYCLES = DEPTH + 4;
  localparam int unsigned RATES[4] = '{10, 50, 90, 100};

  logic             rst;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  if (SKID) begin : g_skid
    gr_skid #(
        .WIDTH(WIDTH)
    ) u_skid (
        .clk      (clk),
        .rst      (rst),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    assign count = '0;
  end else begin : g_fifo
    gr_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst      (rst),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  // Transaction model
  logic        [WIDTH-1:0] queue            [$];
  int unsigned             serial;
  int unsigned             cycle;
  bit                      offer_pending;
  bit                      stalled;
  logic        [WIDTH-1:0] stalled_data;
  bit                      ready_after_edge;
  bit                      reset_before;
  int unsigned             streak;
  int unsigned             capacity;

  // Tallies
  int unsigned             pushed;
  int unsigned             popped;
  int unsigned             flushed;
  int unsigned             resets;
  int unsigned             loaded_resets;
  int unsigned             both_at_full;
  int unsigned             both_at_empty;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_gr_prim: %s cycle %0d: %s", NAME, cycle, what);
      end
    end
  endfunction

  // Put the serial number in the low bits so that every beat differs from its neighbours
  function automatic logic [WIDTH-1:0] next_word();
    logic [WIDTH-1:0] word = '0;
    for (int part = 0; part < WORD_PARTS; part++) begin
      word = WIDTH'({word, $urandom});
    end
    serial++;
    return WIDTH'({word, serial});
  endfunction

  // Drive both sides for the next cycle
  // With hold set, a beat that was not taken stays on the input unchanged.
  task automatic offer(int unsigned push_percent, int unsigned pop_percent, bit hold);
    if (!(hold && offer_pending)) begin
      in_valid = $urandom_range(99) < push_percent;
      in_data  = next_word();
    end
    out_ready = $urandom_range(99) < pop_percent;
  endtask

  // Check one cycle against the model, then let the clock edge pass
  task automatic tick();
    bit push;
    bit pop;
    int unsigned held;

    #1;
    cycle++;
    if (!rst) begin
      held = queue.size();

      // Check the state outputs before the transfers
      if (SKID) begin
        if (!reset_before) begin
          check(in_ready == ready_after_edge, "in_ready follows the inputs within the cycle");
        end
        check(in_ready || held != 0, "in_ready low while empty");
      end else begin
        check(count == CNT_W'(held), $sformatf("count %0d, expected %0d", count, held));
        check(in_ready || held >= DEPTH, $sformatf("in_ready low with %0d beats held", held));
      end
      check(out_valid || held == 0, $sformatf("out_valid low with %0d beats held", held));

      // Check the ready/valid rule on the output
      if (stalled) begin
        check(out_valid, "out_valid dropped before the beat was taken");
        check(out_data == stalled_data, "out_data changed while stalled");
      end

      // Count offers on both sides at the boundaries
      if (in_valid && out_ready) begin
        both_at_empty += int'(held == 0);
        both_at_full += int'(held != 0 && !in_ready);
      end

      // Accept the input beat, then compare the output with the oldest one
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      if (push) begin
        queue.push_back(in_data);
        pushed++;
      end
      if (out_valid) begin
        check(queue.size() != 0, "out_valid with no beat accepted");
        if (queue.size() != 0) begin
          check(out_data == queue[0], $sformatf("out_data %h, expected %h", out_data, queue[0]));
        end
      end
      if (pop && queue.size() != 0) begin
        void'(queue.pop_front());
        popped++;
      end
      if (!SKID) begin
        check(queue.size() <= DEPTH, $sformatf(
              "%0d beats held in a depth of %0d", queue.size(), DEPTH));
      end

      stalled       = out_valid && !out_ready;
      stalled_data  = out_data;
      offer_pending = in_valid && !in_ready;
      streak        = (push && pop) ? streak + 1 : 0;
    end
    reset_before = rst;

    @(posedge clk);
    #1;
    ready_after_edge = in_ready;
    @(negedge clk);
  endtask

  // Reset in the middle of traffic
  // The sources are quiet in reset, as in every instance, and whatever the
  // buffer held is dropped.
  task automatic reset_in_traffic(int unsigned cycles);
    flushed += queue.size();
    loaded_resets += int'(queue.size() != 0);
    resets++;
    rst      = 1'b1;
    in_valid = 1'b0;
    repeat (cycles) begin
      out_ready = 1'($urandom_range(1));
      tick();
    end
    rst = 1'b0;
    queue.delete();
    stalled       = 1'b0;
    offer_pending = 1'b0;
    streak        = 0;
  endtask

  // Stream with both sides always ready, then check the rate
  task automatic stream(string where, int unsigned start_cycles);
    for (int step = 0; step < STREAM_CYCLES; step++) begin
      offer(100, 100, 1'b1);
      tick();
    end
    check(streak >= STREAM_CYCLES - start_cycles, $sformatf(
          "%0d of %0d cycles moved a beat on both sides %s", streak, STREAM_CYCLES, where));
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    bit          hold;

    done          = 1'b0;
    errors        = 0;
    checks        = 0;
    serial        = 0;
    cycle         = 0;
    offer_pending = 1'b0;
    stalled       = 1'b0;
    reset_before  = 1'b1;
    streak        = 0;
    pushed        = 0;
    popped        = 0;
    flushed       = 0;
    resets        = 0;
    loaded_resets = 0;
    both_at_full  = 0;
    both_at_empty = 0;
    rst           = 1'b1;
    in_valid      = 1'b0;
    in_data       = '0;
    out_ready     = 1'b0;
    @(negedge clk);
    repeat (3) tick();
    rst = 1'b0;

    // Stream through the empty buffer
    stream("from empty", 2);

    // Fill with the output stalled
    for (int step = 0; step < FILL_CYCLES; step++) begin
      offer(100, 0, 1'b1);
      tick();
    end
    capacity = queue.size();
    #1;
    check(!in_ready, $sformatf("in_ready high after %0d beats with the output stalled", capacity));
    if (SKID) begin
      check(capacity >= 2, $sformatf("filled to %0d beats, fewer than two", capacity));
    end else begin
      check(capacity == DEPTH, $sformatf("filled to %0d beats, expected %0d", capacity, DEPTH));
    end
    $display("tb_gr_prim: %s filled to %0d beats", NAME, capacity);

    // Stream through the full buffer, then stay near full
    stream("from full", 3);
    for (int step = 0; step < PHASE_CYCLES; step++) begin
      offer(100, 50, 1'b1);
      tick();
    end

    // Drain with the input quiet
    for (int step = 0; step < FILL_CYCLES; step++) begin
      offer(0, 100, 1'b0);
      tick();
    end
    check(queue.size() == 0, $sformatf("%0d beats left after the drain", queue.size()));

    // Reset with the buffer full
    for (int step = 0; step < FILL_CYCLES; step++) begin
      offer(100, 0, 1'b1);
      tick();
    end
    reset_in_traffic(1);
    $display("tb_gr_prim: %s reset when full, %0d beats dropped", NAME, flushed);

    // Random rates on both sides, with a reset in every fourth phase
    for (int phase = 0; phase < CYCLES / PHASE_CYCLES; phase++) begin
      automatic int unsigned reset_step = $urandom_range(PHASE_CYCLES - 1);
      push_percent = RATES[$urandom_range(3)];
      pop_percent  = RATES[$urandom_range(3)];
      hold         = 1'($urandom_range(1));
      for (int step = 0; step < PHASE_CYCLES; step++) begin
        if (phase % 4 == 3 && step == reset_step) begin
          reset_in_traffic($urandom_range(3, 1));
        end
        offer(push_percent, pop_percent, hold);
        tick();
      end
    end

    // Drain what is left
    for (int step = 0; step < FILL_CYCLES; step++) begin
      offer(0, 100, 1'b0);
      tick();
    end
    check(queue.size() == 0, $sformatf("%0d beats left after the last drain", queue.size()));
    check(pushed == popped + flushed, $sformatf(
          "%0d accepted, %0d delivered, %0d dropped", pushed, popped, flushed));

    // Make sure the random traffic reached both boundaries
    check(both_at_empty != 0, "no cycle offered both sides at empty");
    check(both_at_full != 0, "no cycle offered both sides at full");
    check(loaded_resets > 1, $sformatf("only %0d resets with beats held", loaded_resets));

    $display(
        "tb_gr_prim: %s, width %0d%s: %0d accepted, %0d delivered, %0d dropped by %0d resets, %0d offers of both sides at empty, %0d at full, %0d checks, %0d errors",
        NAME, WIDTH, SKID ? "" : $sformatf(", depth %0d", DEPTH), pushed, popped, flushed, resets,
        both_at_empty, both_at_full, checks, errors);
    done = 1'b1;
  end

endmodule
