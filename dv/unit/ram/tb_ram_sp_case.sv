// Single-port wrapper case

module tb_ram_sp_case #(
    parameter string NAME = "single-port",
    parameter int unsigned WIDTH = 50,
    parameter int unsigned DEPTH = 2500,
    parameter int unsigned WR_LAT = gr_ram_pkg::ram_sp_lat(WIDTH, DEPTH),
    parameter int unsigned RD_LAT = WR_LAT,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned TILE_D = gr_ram_pkg::SP_TILE_D;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned WORD_PARTS = (WIDTH + 31) / 32;

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  gr_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .WR_LAT(WR_LAT),
      .RD_LAT(RD_LAT)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic        [WIDTH-1:0] model     [DEPTH];
  int unsigned             addresses [    $];
  bit                      due_valid [SLOTS];
  logic        [WIDTH-1:0] due_data  [SLOTS];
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

  // One of the filled words of tile row `row`
  function automatic int unsigned row_word(input int unsigned row);
    return addresses[row*4+$urandom_range(3)];
  endfunction

  // Drop the enable and scramble the other inputs
  task automatic idle();
    en    = 1'b0;
    we    = 1'($urandom_range(1));
    addr  = AW'($urandom_range(DEPTH - 1));
    wdata = random_word();
  endtask

  // Present one cycle, then check the read data due in the next one
  task automatic tick();
    if (en && !we) begin
      due_valid[(cycle+RD_LAT)%SLOTS] = 1'b1;
      due_data[(cycle+RD_LAT)%SLOTS]  = model[addr];
    end
    if (en && we) begin
      model[addr] = wdata;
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
      due_valid[slot] = 1'b0;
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
      en   = 1'b1;
      we   = 1'b1;
      addr = AW'(addresses[index]);
      tick();
    end

    // Write a word and read it in the next cycle
    for (int trial = 0; trial < 64; trial++) begin
      automatic logic [AW-1:0] address = pool_address();
      en   = 1'b1;
      we   = 1'b1;
      addr = address;
      tick();
      en   = 1'b1;
      we   = 1'b0;
      addr = address;
      tick();
    end

    // Read another row, then the same word, two cycles after a write
    // With the write pipe deeper than the read pipe, the read of another
    // row would meet the write at the port, and the read of the same word
    // would return the old data.
    for (int trial = 0; trial < 64; trial++) begin
      automatic int unsigned row = $urandom_range(ROWS - 1);
      automatic int unsigned other_row = (row + 1) % ROWS;
      automatic int unsigned written = row_word(row);
      automatic int unsigned other_word = row_word(other_row);
      for (int same = 0; same < 2; same++) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = AW'(written);
        tick();
        tick();
        en   = 1'b1;
        we   = 1'b0;
        addr = AW'((same == 1) ? written : other_word);
        tick();
      end
    end
    repeat (RD_LAT + 2) tick();

    // Read back to back from the first and the last rows inward
    for (int index = 0; index < addresses.size(); index++) begin
      en   = 1'b1;
      we   = 1'b0;
      addr = AW'((index % 2 == 0) ? addresses[index/2] : addresses[addresses.size()-1-index/2]);
      tick();
    end
    repeat (RD_LAT + 2) tick();

    // Mix reads, writes and idle cycles
    for (int step = 0; step < CYCLES; step++) begin
      en   = $urandom_range(3) != 0;
      we   = 1'($urandom_range(1));
      addr = pool_address();
      tick();
    end
    repeat (RD_LAT + 2) tick();

    $display(
        "tb_gr_ram: %s, width %0d, depth %0d, write latency %0d, read latency %0d: %0d checks, %0d errors",
        NAME, WIDTH, DEPTH, WR_LAT, RD_LAT, checks, errors);
    done = 1'b1;
  end

endmodule
