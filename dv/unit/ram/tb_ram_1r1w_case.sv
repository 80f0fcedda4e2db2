// One-read one-write wrapper case

module tb_ram_1r1w_case #(
    parameter string NAME = "wide",
    parameter int unsigned WIDTH = 70,
    parameter int unsigned DEPTH = 300,
    parameter int unsigned WR_LAT = gr_ram_pkg::ram_1r1w_lat(WIDTH, DEPTH),
    parameter int unsigned READ_COPIES = 1,
    parameter int unsigned RD_LAT = gr_ram_pkg::ram_1r1w_rd_lat(WIDTH, DEPTH, READ_COPIES),
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned TILE_D = gr_ram_pkg::RF_TILE_D;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SAMPLE_LAT = (RD_LAT < WR_LAT) ? RD_LAT : WR_LAT;
  localparam int unsigned WORD_PARTS = (WIDTH + 31) / 32;

  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  gr_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .WR_LAT     (WR_LAT),
      .READ_COPIES(READ_COPIES),
      .RD_LAT     (RD_LAT)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   ({READ_COPIES{re}}),
      .raddr({READ_COPIES{raddr}}),
      .rdata(rdata)
  );

  logic        [WIDTH-1:0] model       [DEPTH];
  int unsigned             addresses   [    $];
  bit                      land_valid  [SLOTS];
  logic        [   AW-1:0] land_addr   [SLOTS];
  logic        [WIDTH-1:0] land_data   [SLOTS];
  bit                      sample_valid[SLOTS];
  logic        [   AW-1:0] sample_addr [SLOTS];
  bit                      due_valid   [SLOTS];
  logic        [WIDTH-1:0] due_data    [SLOTS];
  logic        [WIDTH-1:0] held;
  bit                      have_held;
  int unsigned             cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int part = 0; part < WORD_PARTS; part++) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  function automatic logic [AW-1:0] pool_address();
    return AW'(addresses[$urandom_range(addresses.size()-1)]);
  endfunction

  // Drop the enables and scramble the other inputs
  task automatic idle();
    we    = 1'b0;
    re    = 1'b0;
    waddr = AW'($urandom_range(DEPTH - 1));
    raddr = AW'($urandom_range(DEPTH - 1));
    wdata = random_word();
  endtask

  // Present one cycle, then check the read data due in the next one
  // The model array is sampled and written in the cycles in which the
  // wrapper's array is, a read before the write of its own cycle, and
  // rdata must hold the last answer until the next one.
  task automatic tick();
    if (re) begin
      sample_valid[(cycle+SAMPLE_LAT-1)%SLOTS] = 1'b1;
      sample_addr[(cycle+SAMPLE_LAT-1)%SLOTS]  = raddr;
    end
    if (we) begin
      land_valid[(cycle+WR_LAT-1)%SLOTS] = 1'b1;
      land_addr[(cycle+WR_LAT-1)%SLOTS]  = waddr;
      land_data[(cycle+WR_LAT-1)%SLOTS]  = wdata;
    end
    if (sample_valid[cycle%SLOTS]) begin
      sample_valid[cycle%SLOTS] = 1'b0;
      due_valid[(cycle+RD_LAT-SAMPLE_LAT+1)%SLOTS] = 1'b1;
      due_data[(cycle+RD_LAT-SAMPLE_LAT+1)%SLOTS] = model[sample_addr[cycle%SLOTS]];
    end
    if (land_valid[cycle%SLOTS]) begin
      land_valid[cycle%SLOTS] = 1'b0;
      model[land_addr[cycle%SLOTS]] = land_data[cycle%SLOTS];
    end
    @(negedge clk);
    cycle++;
    if (due_valid[cycle%SLOTS]) begin
      due_valid[cycle%SLOTS] = 1'b0;
      held                   = due_data[cycle%SLOTS];
      have_held              = 1'b1;
    end
    if (have_held) begin
      checks++;
      if (rdata !== held) begin
        errors++;
        if (errors < 5) begin
          $display("tb_gr_ram: %s cycle %0d read %h, expected %h", NAME, cycle, rdata, held);
        end
      end
    end
    idle();
  endtask

  initial begin
    done      = 1'b0;
    errors    = 0;
    checks    = 0;
    cycle     = 0;
    have_held = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      due_valid[slot]    = 1'b0;
      land_valid[slot]   = 1'b0;
      sample_valid[slot] = 1'b0;
    end

    // Pick the first, last and two other words of every tile row
    for (int row = 0; row < ROWS; row++) begin
      automatic int unsigned first = row * TILE_D;
      automatic int unsigned last = (first + TILE_D - 1 < DEPTH) ? first + TILE_D - 1 : DEPTH - 1;
      addresses.push_back(first);
      addresses.push_back(last);
      addresses.push_back($urandom_range(last, first));
      addresses.push_back($urandom_range(last, first));
    end

    idle();
    wait (!rst);
    @(negedge clk);

    // Fill the chosen words
    foreach (addresses[index]) begin
      we    = 1'b1;
      waddr = AW'(addresses[index]);
      tick();
    end

    // Read and write one word in one cycle, then read it again
    // Every other time, write it again in the second cycle.
    for (int trial = 0; trial < 64; trial++) begin
      automatic logic [AW-1:0] address = pool_address();
      we    = 1'b1;
      re    = 1'b1;
      waddr = address;
      raddr = address;
      tick();
      we    = trial % 2 == 1;
      re    = 1'b1;
      waddr = address;
      raddr = address;
      tick();
    end

    // Read back to back from the first and the last rows inward
    for (int index = 0; index < addresses.size(); index++) begin
      re    = 1'b1;
      raddr = AW'((index % 2 == 0) ? addresses[index/2] : addresses[addresses.size()-1-index/2]);
      tick();
    end
    repeat (RD_LAT + WR_LAT + 2) tick();

    // Mix reads, writes and idle cycles
    for (int step = 0; step < CYCLES; step++) begin
      we    = 1'($urandom_range(1));
      re    = $urandom_range(3) != 0;
      waddr = pool_address();
      raddr = ($urandom_range(3) == 0) ? waddr : pool_address();
      tick();
    end
    repeat (RD_LAT + WR_LAT + 2) tick();

    $display(
        "tb_gr_ram: %s, width %0d, depth %0d, write latency %0d, read latency %0d, %0d read copies: %0d checks, %0d errors",
        NAME, WIDTH, DEPTH, WR_LAT, RD_LAT, READ_COPIES, checks, errors);
    done = 1'b1;
  end

endmodule
