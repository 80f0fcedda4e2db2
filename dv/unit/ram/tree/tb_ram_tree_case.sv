// RAM wrapper tree case

module tb_ram_tree_case
  import gr_ram_pkg::*;
  import tb_ram_tree_pkg::*;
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
  localparam int unsigned WORD_PARTS = (WIDTH + 31) / 32;

  // Tree shape
  localparam int unsigned COLS = SINGLE ? ram_sp_cols(WIDTH, DEPTH) :
      PACKED ? ram_pack_cols(WIDTH, DEPTH, BANKS) : ram_1r1w_cols(WIDTH, DEPTH);
  localparam int unsigned ROWS = SINGLE ? ram_sp_rows(WIDTH, DEPTH) : ram_1r1w_rows(WIDTH, DEPTH);
  localparam int unsigned TILE_D = SINGLE ? SP_TILE_D : RF_TILE_D;
  localparam int unsigned GROUPS = ram_groups(COLS, ROWS);
  localparam int unsigned CLUSTERS = ram_clusters(COLS, ROWS);
  localparam int unsigned GROUP_WORDS = ram_group_rows(COLS, ROWS) * TILE_D;

  // Natural latencies and the larger pair
  localparam int unsigned NATURAL_WR = SINGLE ? ram_sp_lat(WIDTH, DEPTH) :
      PACKED ? ram_pack_lat(WIDTH, DEPTH, BANKS) : ram_1r1w_lat(WIDTH, DEPTH);
  localparam int unsigned NATURAL_RD = SINGLE ? NATURAL_WR :
      PACKED ? ram_pack_rd_lat(WIDTH, DEPTH, BANKS, READ_COPIES) : ram_1r1w_rd_lat(WIDTH, DEPTH, READ_COPIES);
  localparam int unsigned WR_LAT = LARGER ? NATURAL_WR + 1 : NATURAL_WR;
  localparam int unsigned RD_LAT = LARGER ? NATURAL_WR + 3 : NATURAL_RD;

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

  case_random  generator;
  flat_model   model;
  traffic      plan;
  step_t       step;
  int unsigned cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int part = 0; part < WORD_PARTS; part++) begin
      word = WIDTH'({word, generator.next()});
    end
    return word;
  endfunction

  // Drop the requests and scramble the other inputs
  task automatic idle();
    we    = '0;
    re    = 1'b0;
    waddr = AW'(generator.range(DEPTH - 1));
    raddr = AW'(generator.range(DEPTH - 1));
    for (int bank = 0; bank < BANKS; bank++) begin
      wdata[bank] = random_word();
    end
  endtask

  // Present one planned cycle and check the output of the next
  task automatic tick();
    if (step.write) begin
      we    = BANKS'(step.mask);
      waddr = AW'(step.write_address);
    end
    if (step.read) begin
      re    = 1'b1;
      raddr = AW'(step.read_address);
    end
    model.request(cycle, step, word_t'(wdata));

    @(negedge clk);
    model.clock(cycle);
    cycle++;
    model.check(cycle, word_t'(rdata));
    idle();
  endtask

  initial begin
    shape_t shape;
    int     refused;

    done    = 1'b0;
    errors  = 0;
    checks  = 0;
    cycle   = 0;
    refused = 0;
    shape   = '{
        label: $sformatf(
            "%s %s, %0d clusters, %0d groups, %0d read copies, write latency %0d, read latency %0d",
            KIND,
            NAME,
            CLUSTERS,
            GROUPS,
            READ_COPIES,
            WR_LAT,
            RD_LAT
        ),
        single: SINGLE,
        width: WIDTH,
        depth: DEPTH,
        banks: BANKS,
        groups: GROUPS,
        clusters: CLUSTERS,
        group_words: GROUP_WORDS,
        cluster_groups: RAM_CLUSTER_GROUPS,
        write_latency: WR_LAT,
        read_latency: RD_LAT,
        cycles: CYCLES
    };
    generator = new(WIDTH * 7919 + DEPTH * 31 + READ_COPIES * 3 + int'(LARGER));
    model     = new(shape);
    plan      = new(shape, generator);

    // Refuse a shape without clusters or latencies past the model slots
    if ((CLUSTERS < 2) || (RD_LAT + 2 > SLOTS) || (WR_LAT == 0) || (RD_LAT == 0) || (BANKS * WIDTH > WORD_BITS)) begin
      $display("tb_ram_tree: %s cannot run, it needs two clusters and latencies from 1 to %0d", shape.label,
               SLOTS - 2);
      refused = 1;
    end

    idle();
    wait (!rst);
    @(negedge clk);
    $display("tb_ram_tree: %s, %0d words in groups of %0d, started", shape.label, DEPTH, GROUP_WORDS);

    // Run the phases
    for (int phase = 0; phase < PHASES; phase++) begin
      plan.plan(phase);
      while (plan.steps.size() > 0) begin
        step = plan.steps.pop_front();
        tick();
      end
      $display("tb_ram_tree: %s, %s done at cycle %0d: %0d reads, %0d checks, %0d errors", shape.label,
               plan.phase_name(phase), cycle, model.reads, model.checks, model.errors);
    end

    // Fail a case whose traffic missed a write and read hazard
    $display("tb_ram_tree: %s, reads at the edge of their write %0d, one to three edges after it %0d, %0d and %0d",
             shape.label, model.same_edge, model.after_write[1], model.after_write[2], model.after_write[3]);
    if (((model.same_edge == 0) && !SINGLE) || (model.after_write[1] == 0) || (model.after_write[2] == 0) ||
        (model.after_write[3] == 0)) begin
      $display("tb_ram_tree: %s, traffic missed a hazard", shape.label);
      refused++;
    end

    // Give the counts a cycle to reach the ports before done
    errors = model.errors + refused;
    checks = model.checks;
    @(negedge clk);
    done = 1'b1;
  end

endmodule
