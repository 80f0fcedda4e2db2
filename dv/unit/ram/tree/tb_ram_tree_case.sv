// RAM wrapper tree case

module tb_ram_tree_case
  import gr_ram_pkg::*;
#(
    parameter string NAME = "narrow",
    parameter string KIND = "1r1w",
    parameter int unsigned WIDTH = 40,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned BANKS = 1,
    parameter int unsigned READ_COPIES = 1,
    parameter bit LARGER = 1'b0,
    parameter int unsigned CYCLES = 3000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam bit SINGLE = KIND == "sp";
  localparam bit PACKED = KIND == "pack";
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned WORD_PARTS = (WIDTH + 31) / 32;

  // Tree shape
  localparam int unsigned COLS = SINGLE ? ram_sp_cols(WIDTH, DEPTH) :
      PACKED ? ram_pack_cols(WIDTH, DEPTH, BANKS) : ram_1r1w_cols(WIDTH, DEPTH);
  localparam int unsigned ROWS = SINGLE ? ram_sp_rows(WIDTH, DEPTH) : ram_1r1w_rows(WIDTH, DEPTH);
  localparam int unsigned TILE_D = SINGLE ? SP_TILE_D : RF_TILE_D;
  localparam int unsigned GROUPS = ram_groups(COLS, ROWS);
  localparam int unsigned CLUSTERS = ram_clusters(COLS, ROWS);
  localparam int unsigned GROUP_WORDS = ram_group_rows(COLS, ROWS) * TILE_D;
  localparam int unsigned CLUSTER_WORDS = GROUP_WORDS * RAM_CLUSTER_GROUPS;

  // Natural latencies and the larger pair
  localparam int unsigned NATURAL_WR = SINGLE ? ram_sp_lat(WIDTH, DEPTH) :
      PACKED ? ram_pack_lat(WIDTH, DEPTH, BANKS) : ram_1r1w_lat(WIDTH, DEPTH);
  localparam int unsigned NATURAL_RD = SINGLE ? NATURAL_WR :
      PACKED ? ram_pack_rd_lat(WIDTH, DEPTH, BANKS, READ_COPIES) : ram_1r1w_rd_lat(WIDTH, DEPTH, READ_COPIES);
  localparam int unsigned WR_LAT = LARGER ? NATURAL_WR + 1 : NATURAL_WR;
  localparam int unsigned RD_LAT = LARGER ? NATURAL_WR + 3 : NATURAL_RD;

  // A read samples the array with the writes of its own cycle when it is at
  // least as slow as a write, and RD_LAT - 1 cycles after it is presented
  // when it is faster. A write that reaches the array in the sampling cycle
  // is not seen.
  localparam int unsigned SAMPLE_LAT = (RD_LAT < WR_LAT) ? RD_LAT : WR_LAT;

  logic [BANKS-1:0]            we;
  logic [   AW-1:0]            waddr;
  logic [BANKS-1:0][WIDTH-1:0] wdata;
  logic                        re;
  logic [   AW-1:0]            raddr;
  logic [BANKS-1:0][WIDTH-1:0] rdata;

  if (SINGLE) begin : g_sp
    gr_ram_sp #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .WR_LAT(WR_LAT),
        .RD_LAT(RD_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .en   (re || (|we)),
        .we   (|we),
        .addr ((|we) ? waddr : raddr),
        .wdata(wdata[0]),
        .rdata(rdata[0])
    );
  end else if (PACKED) begin : g_pack
    gr_ram_1r1w_pack #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .BANKS      (BANKS),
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
  end else begin : g_1r1w
    gr_ram_1r1w #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .WR_LAT     (WR_LAT),
        .READ_COPIES(READ_COPIES),
        .RD_LAT     (RD_LAT)
    ) u_ram (
        .clk  (clk),
        .rst  (rst),
        .we   (we[0]),
        .waddr(waddr),
        .wdata(wdata[0]),
        .re   ({READ_COPIES{re}}),
        .raddr({READ_COPIES{raddr}}),
        .rdata(rdata[0])
    );
  end

  // Flat array model
  logic        [BANKS-1:0][WIDTH-1:0] model        [DEPTH];
  bit                                 known        [DEPTH];
  bit                                 write_due    [SLOTS];
  logic        [         AW-1:0]      write_address[SLOTS];
  logic        [      BANKS-1:0]      write_mask   [SLOTS];
  logic        [BANKS-1:0][WIDTH-1:0] write_data   [SLOTS];
  bit                                 sample_due   [SLOTS];
  int unsigned                        sample_address[SLOTS];
  int unsigned                        sample_cycle [SLOTS];
  bit                                 data_due     [SLOTS];
  bit                                 data_known   [SLOTS];
  logic        [BANKS-1:0][WIDTH-1:0] data_word    [SLOTS];
  int unsigned                        data_address [SLOTS];
  int unsigned                        data_cycle   [SLOTS];

  // Expected output
  logic        [BANKS-1:0][WIDTH-1:0] held;
  bit                                 held_known;
  int unsigned                        held_address;
  int unsigned                        held_cycle;

  string                              label;
  int unsigned                        cycle;
  int unsigned                        arrivals;
  int unsigned                        hot          [$];
  int unsigned                        recent       [$];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int part = 0; part < WORD_PARTS; part++) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  function automatic logic [BANKS-1:0] random_mask();
    return BANKS'($urandom_range((1 << BANKS) - 1, 1));
  endfunction

  function automatic int unsigned word_in_group(input int unsigned group, input int unsigned offset);
    int unsigned base = group * GROUP_WORDS;
    int unsigned limit = (base + GROUP_WORDS < DEPTH) ? base + GROUP_WORDS : DEPTH;
    return base + offset % (limit - base);
  endfunction

  function automatic int unsigned word_in_cluster(input int unsigned cluster, input int unsigned offset);
    int unsigned base = cluster * CLUSTER_WORDS;
    int unsigned limit = (base + CLUSTER_WORDS < DEPTH) ? base + CLUSTER_WORDS : DEPTH;
    return base + offset % (limit - base);
  endfunction

  // Any word of another cluster, or of another group where there is one cluster
  function automatic int unsigned other_row(input int unsigned address);
    int unsigned offset = $urandom;
    if (CLUSTERS > 1) begin
      return word_in_cluster((address / CLUSTER_WORDS + $urandom_range(CLUSTERS - 1, 1)) % CLUSTERS, offset);
    end
    return word_in_group((address / GROUP_WORDS + $urandom_range(GROUPS - 1, 1)) % GROUPS, offset);
  endfunction

  // Another group of the same cluster where the cluster has one
  function automatic int unsigned neighbour_group(input int unsigned address);
    int unsigned group = address / GROUP_WORDS;
    int unsigned first = (address / CLUSTER_WORDS) * RAM_CLUSTER_GROUPS;
    int unsigned count = (first + RAM_CLUSTER_GROUPS < GROUPS) ? RAM_CLUSTER_GROUPS : GROUPS - first;
    if (count < 2) begin
      return other_row(address);
    end
    return word_in_group(first + (group - first + $urandom_range(count - 1, 1)) % count, $urandom);
  endfunction

  // Boundary words half the time, else any word or a recent write
  function automatic int unsigned pick_address();
    case ($urandom_range(3))
      0, 1: return hot[$urandom_range(hot.size() - 1)];
      2: return $urandom_range(DEPTH - 1);
      default: return (recent.size() > 0) ? recent[$urandom_range(recent.size() - 1)] : 0;
    endcase
  endfunction

  // Drop the requests and scramble the other inputs
  task automatic idle();
    we    = '0;
    re    = 1'b0;
    waddr = AW'($urandom_range(DEPTH - 1));
    raddr = AW'($urandom_range(DEPTH - 1));
    for (int bank = 0; bank < BANKS; bank++) begin
      wdata[bank] = random_word();
    end
  endtask

  task automatic write_word(input int unsigned address, input logic [BANKS-1:0] mask);
    if (address >= DEPTH) $fatal(1, "tb_ram_tree: %s write of word %0d", label, address);
    we    = mask;
    waddr = AW'(address);
    for (int bank = 0; bank < BANKS; bank++) begin
      wdata[bank] = random_word();
    end
  endtask

  task automatic read_word(input int unsigned address);
    if (address >= DEPTH) $fatal(1, "tb_ram_tree: %s read of word %0d", label, address);
    re    = 1'b1;
    raddr = AW'(address);
  endtask

  // Sample a word for the read presented in cycle `presented`
  task automatic read_slot(input int unsigned address, input int unsigned presented);
    data_due[(presented+RD_LAT)%SLOTS]     = 1'b1;
    data_known[(presented+RD_LAT)%SLOTS]   = known[address];
    data_word[(presented+RD_LAT)%SLOTS]    = model[address];
    data_address[(presented+RD_LAT)%SLOTS] = address;
    data_cycle[(presented+RD_LAT)%SLOTS]   = presented;
  endtask

  task automatic write_slot(input logic [AW-1:0] address, input logic [BANKS-1:0] mask,
                            input logic [BANKS-1:0][WIDTH-1:0] data);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (mask[bank]) begin
        model[address][bank] = data[bank];
      end
    end
    if (mask == '1) begin
      known[address] = 1'b1;
    end
  endtask

  // Apply the model at the clock edge that ends the current cycle
  task automatic model_edge();
    if (sample_due[cycle%SLOTS]) begin
      sample_due[cycle%SLOTS] = 1'b0;
      read_slot(sample_address[cycle%SLOTS], sample_cycle[cycle%SLOTS]);
    end
    if (write_due[cycle%SLOTS]) begin
      write_due[cycle%SLOTS] = 1'b0;
      write_slot(write_address[cycle%SLOTS], write_mask[cycle%SLOTS], write_data[cycle%SLOTS]);
    end
  endtask

  // Present one cycle, then check the output of the next
  // A single-port case keeps one of the two requests of a cycle.
  task automatic tick();
    if (SINGLE && re && (|we)) begin
      if ($urandom_range(1) == 0) begin
        re = 1'b0;
      end else begin
        we = '0;
      end
    end
    if (|we) begin
      write_due[(cycle+WR_LAT-1)%SLOTS]     = 1'b1;
      write_address[(cycle+WR_LAT-1)%SLOTS] = waddr;
      write_mask[(cycle+WR_LAT-1)%SLOTS]    = we;
      write_data[(cycle+WR_LAT-1)%SLOTS]    = wdata;
      recent.push_back(int'(waddr));
      if (recent.size() > 8) begin
        void'(recent.pop_front());
      end
    end
    if (re) begin
      sample_due[(cycle+SAMPLE_LAT-1)%SLOTS]     = 1'b1;
      sample_address[(cycle+SAMPLE_LAT-1)%SLOTS] = int'(raddr);
      sample_cycle[(cycle+SAMPLE_LAT-1)%SLOTS]   = cycle;
    end

    @(negedge clk);
    model_edge();
    cycle++;

    if (data_due[cycle%SLOTS]) begin
      data_due[cycle%SLOTS] = 1'b0;
      held                  = data_word[cycle%SLOTS];
      held_known            = data_known[cycle%SLOTS];
      held_address          = data_address[cycle%SLOTS];
      held_cycle            = data_cycle[cycle%SLOTS];
      arrivals++;
    end
    if (held_known) begin
      checks++;
      if (rdata !== held) begin
        errors++;
        if (errors <= 5) begin
          $display("tb_ram_tree: MISMATCH %s, cycle %0d, read of word %0d presented in cycle %0d: expected %h, seen %h",
                   label, cycle, held_address, held_cycle, held, rdata);
        end
      end
    end
    idle();
  endtask

  task automatic report(input string phase);
    $display("tb_ram_tree: %s, %s done at cycle %0d: %0d reads, %0d checks, %0d errors", label, phase, cycle, arrivals,
             checks, errors);
  endtask

  initial begin
    done       = 1'b0;
    errors     = 0;
    checks     = 0;
    cycle      = 0;
    arrivals   = 0;
    held_known = 1'b0;
    label      = $sformatf("%s %s, %0d clusters, %0d groups, %0d read copies, write latency %0d, read latency %0d", KIND,
                           NAME, CLUSTERS, GROUPS, READ_COPIES, WR_LAT, RD_LAT);
    for (int slot = 0; slot < SLOTS; slot++) begin
      write_due[slot]  = 1'b0;
      sample_due[slot] = 1'b0;
      data_due[slot]   = 1'b0;
    end
    for (int address = 0; address < DEPTH; address++) begin
      known[address] = 1'b0;
    end

    // Refuse a shape without clusters
    if ((CLUSTERS < 2) || (RD_LAT + 2 > SLOTS) || (WR_LAT == 0) || (SAMPLE_LAT == 0)) begin
      $display("tb_ram_tree: %s cannot run, it needs two clusters and latencies from 1 to %0d", label, SLOTS - 2);
      errors++;
    end

    // Collect the first and last words of every group
    for (int group = 0; group < GROUPS; group++) begin
      automatic int unsigned first = group * GROUP_WORDS;
      automatic int unsigned last = word_in_group(group, GROUP_WORDS - 1);
      hot.push_back(first);
      hot.push_back(first + 1);
      hot.push_back(last);
      hot.push_back($urandom_range(last, first));
    end
    hot.push_back(DEPTH - 1);

    idle();
    wait (!rst);
    @(negedge clk);
    $display("tb_ram_tree: %s, %0d words in groups of %0d, started", label, DEPTH, GROUP_WORDS);

    // Fill every word, reading behind the writes of a two-port case
    for (int address = 0; address < DEPTH; address++) begin
      write_word(address, '1);
      if (!SINGLE) begin
        read_word($urandom_range(address));
      end
      tick();
    end
    report("fill");

    // Read and write every cycle at random words
    for (int step = 0; step < CYCLES; step++) begin
      if ($urandom_range(3) != 0) begin
        write_word(pick_address(), random_mask());
      end
      if ($urandom_range(3) != 0) begin
        read_word(pick_address());
      end
      tick();
    end
    report("random traffic");

    // Write and read one word in bursts
    for (int burst = 0; burst < 48; burst++) begin
      automatic int unsigned address = pick_address();
      automatic int unsigned length = $urandom_range(8, 2);
      for (int step = 0; step < length; step++) begin
        write_word(address, random_mask());
        read_word(address);
        tick();
      end
    end
    report("bursts to one word");

    // Alternate between clusters and between the groups of one cluster
    // Each read is of the word written in the cycle before.
    for (int burst = 0; burst < 48; burst++) begin
      automatic int unsigned offset = $urandom;
      automatic int unsigned previous = word_in_cluster(0, offset);
      for (int step = 0; step < 8; step++) begin
        automatic int unsigned address;
        if (burst % 2 == 0) begin
          address = word_in_cluster(step % CLUSTERS, offset);
        end else begin
          address = word_in_group(step % GROUPS, offset);
        end
        write_word(address, random_mask());
        read_word(previous);
        tick();
        previous = address;
      end
    end
    report("bursts across clusters and groups");

    // Cross every group boundary in both directions
    for (int group = 1; group <= GROUPS; group++) begin
      automatic int unsigned upper = (group < GROUPS) ? group * GROUP_WORDS : 0;
      automatic int unsigned lower = (upper > 0) ? upper - 1 : DEPTH - 1;
      write_word(lower, '1);
      read_word(upper);
      tick();
      write_word(upper, '1);
      read_word(lower);
      tick();
      read_word(upper);
      tick();
      write_word(lower, random_mask());
      read_word(lower);
      tick();
      read_word(upper);
      tick();
      read_word(lower);
      tick();
    end
    report("group boundaries");

    // Read the written word or another row one, two and three cycles later
    for (int trial = 0; trial < 96; trial++) begin
      for (int distance = 1; distance <= 3; distance++) begin
        automatic int unsigned address = pick_address();
        automatic int unsigned target;
        case (trial % 3)
          0: target = address;
          1: target = other_row(address);
          default: target = neighbour_group(address);
        endcase
        write_word(address, random_mask());
        if ($urandom_range(1) == 0) begin
          read_word(other_row(address));
        end
        tick();
        for (int gap = 1; gap < distance; gap++) begin
          if ($urandom_range(1) == 0) begin
            read_word(pick_address());
          end
          tick();
        end
        read_word(target);
        if (trial % 3 == 0) begin
          write_word(other_row(address), random_mask());
        end
        tick();
        if (trial % 3 != 0) begin
          read_word(address);
          tick();
        end
      end
    end
    report("reads after writes");

    // Hold the read data over idle cycles and writes to its own word
    for (int trial = 0; trial < 32; trial++) begin
      automatic int unsigned address = pick_address();
      read_word(address);
      tick();
      repeat ($urandom_range(RD_LAT + 3, 1)) begin
        if ($urandom_range(1) == 0) begin
          write_word(address, random_mask());
        end
        tick();
      end
      read_word(address);
      tick();
    end
    repeat (RD_LAT + 2) tick();
    report("held data");

    done = 1'b1;
  end

endmodule
