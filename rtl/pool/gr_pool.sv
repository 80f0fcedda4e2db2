// Root table, node pool and run pool of one level

module gr_pool
  import gr_pkg::*;
#(
    parameter int unsigned LEVEL  = 0,
    parameter int unsigned RESETS = 1
) (
    input  logic               clk,
    input  logic [RESETS-1:0]  rst,
           gr_pool_rd_if.pool  rd0,
           gr_pool_rd_if.pool  rd1,
           gr_pool_ctl_if.pool ctl,
    output logic               init_done
);

  localparam bit IS_ROOT = (LEVEL == 0);
  localparam int unsigned NODE_ENTRIES = IS_ROOT ? ROOTS : NODE_DEPTH[LEVEL];
  localparam int unsigned NODE_ENTRY_AW = IS_ROOT ? ROOT_AW : $clog2(NODE_DEPTH[LEVEL]);
  localparam int unsigned NODE_ENTRY_W = IS_ROOT ? NODE_W + ROOT_EXT_W : NODE_W;
  localparam int unsigned RUN_ROWS = RUN_DEPTH[LEVEL] / RUN_BANKS;
  localparam int unsigned RUN_LEVEL_AW = $clog2(RUN_DEPTH[LEVEL]);
  localparam int unsigned RUN_ROW_LEVEL_AW = RUN_LEVEL_AW - RUN_BANK_W;
  localparam int unsigned RUN_LAT = RUN_RD_LAT[LEVEL];
  localparam int unsigned NODE_COPIES = node_read_copies(LEVEL);
  localparam int unsigned RUN_COPIES = run_read_copies(LEVEL);
  localparam int unsigned PAIR_COPIES = run_pair_copies(LEVEL);

  typedef enum logic {
    INIT_SWEEP,
    INIT_DONE
  } init_state_e;

  init_state_e                                        init_state;
  logic        [NODE_ENTRY_AW-1:0]                    sweep_addr;
  logic                                               sweep;

  // Node or root entry write, shared by every copy
  logic                                               node_we;
  logic        [NODE_ENTRY_AW-1:0]                    node_waddr;
  logic        [ NODE_ENTRY_W-1:0]                    node_wdata;
  logic        [ NODE_ENTRY_W-1:0]                    node_ctl_rdata;
  logic        [NODE_ENTRY_AW-1:0]                    node_ctl_addr;
  logic        [        LANES-1:0][  NODE_COPIES-1:0] node_re;
  logic        [        LANES-1:0][  NODE_COPIES-1:0][NODE_ENTRY_AW-1:0] node_raddr;
  logic        [        LANES-1:0][ NODE_ENTRY_W-1:0] node_rdata;

  // Run word reads per lane and copy
  logic        [        LANES-1:0][   RUN_COPIES-1:0] run_en;
  logic        [        LANES-1:0][   RUN_COPIES-1:0][RUN_LEVEL_AW-1:0] run_addr;
  logic        [        LANES-1:0][   RUN_BANK_W-1:0] run_bank_q;
  logic        [    RUN_BANKS-1:0]                    run_bank_we;
  run_t        [        LANES-1:0][    RUN_BANKS-1:0] run_bank_rdata;

  // Sweep the root table, one entry per cycle
  if (IS_ROOT) begin : g_sweep
    always_ff @(posedge clk) begin
      if (rst[0]) begin
        init_state <= INIT_SWEEP;
        sweep_addr <= '0;
      end else if (init_state == INIT_SWEEP) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == NODE_ENTRY_AW'(NODE_ENTRIES - 1)) begin
          init_state <= INIT_DONE;
        end
      end
    end
  end else begin : g_no_sweep
    assign sweep_addr = '0;

    always_ff @(posedge clk) begin
      if (rst[0]) begin
        init_state <= INIT_SWEEP;
      end else begin
        init_state <= INIT_DONE;
      end
    end
  end

  assign sweep         = IS_ROOT && (init_state == INIT_SWEEP);
  assign init_done     = (init_state == INIT_DONE);

  // Select the sweep or the control port as the writer
  assign node_ctl_addr = NODE_ENTRY_AW'(ctl.node_addr);
  assign node_we       = sweep || (ctl.node_en && ctl.node_we);
  assign node_waddr    = sweep ? sweep_addr : node_ctl_addr;

  if (IS_ROOT) begin : g_root_wdata
    assign node_wdata = sweep ? '0 : {ctl.root_wdata, ctl.node_wdata};
  end else begin : g_node_wdata
    assign node_wdata = ctl.node_wdata;
  end

  // Lane read ports
  for (genvar copy = 0; copy < NODE_COPIES; copy++) begin : g_node_copy
    assign node_re[0][copy]    = rd0.node_en[copy];
    assign node_re[1][copy]    = rd1.node_en[copy];
    assign node_raddr[0][copy] = NODE_ENTRY_AW'(rd0.node_addr[copy]);
    assign node_raddr[1][copy] = NODE_ENTRY_AW'(rd1.node_addr[copy]);
  end

  for (genvar copy = 0; copy < RUN_COPIES; copy++) begin : g_run_copy
    assign run_en[0][copy]   = rd0.run_en[copy];
    assign run_en[1][copy]   = rd1.run_en[copy];
    assign run_addr[0][copy] = RUN_LEVEL_AW'(rd0.run_addr[copy]);
    assign run_addr[1][copy] = RUN_LEVEL_AW'(rd1.run_addr[copy]);
  end

  // Address bits above the depth of this level and copies beyond its count are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_addr_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_addr_bits = ^{rd0.node_en, rd1.node_en, rd0.node_addr, rd1.node_addr, ctl.node_addr,
                              rd0.run_en, rd1.run_en, rd0.run_addr, rd1.run_addr, ctl.run_row};

  // Node lane copies
  for (genvar lane = 0; lane < LANES; lane++) begin : g_node_lane
    gr_ram_1r1w #(
        .WIDTH      (NODE_ENTRY_W),
        .DEPTH      (NODE_ENTRIES),
        .WR_LAT     (NODE_WR_LAT[LEVEL]),
        .READ_COPIES(NODE_COPIES),
        .RD_LAT     (NODE_RD_LAT[LEVEL])
    ) u_ram (
        .clk  (clk),
        .rst  (rst[0]),
        .we   (node_we),
        .waddr(node_waddr),
        .wdata(node_wdata),
        .re   (node_re[lane]),
        .raddr(node_raddr[lane]),
        .rdata(node_rdata[lane])
    );
  end

  // Node control copy
  gr_ram_sp #(
      .WIDTH (NODE_ENTRY_W),
      .DEPTH (NODE_ENTRIES),
      .WR_LAT(NODE_WR_LAT[LEVEL]),
      .RD_LAT(NODE_CTL_RD_LAT[LEVEL])
  ) u_node_ctl (
      .clk  (clk),
      .rst  (rst[0]),
      .en   (sweep || ctl.node_en),
      .we   (node_we),
      .addr (node_waddr),
      .wdata(node_wdata),
      .rdata(node_ctl_rdata)
  );

  // Split node word and root extension
  if (IS_ROOT) begin : g_root_rdata
    assign rd0.node_rdata = node_rdata[0][NODE_W-1:0];
    assign rd0.root_rdata = node_rdata[0][NODE_W+:ROOT_EXT_W];
    assign rd1.node_rdata = node_rdata[1][NODE_W-1:0];
    assign rd1.root_rdata = node_rdata[1][NODE_W+:ROOT_EXT_W];
    assign ctl.node_rdata = node_ctl_rdata[NODE_W-1:0];
    assign ctl.root_rdata = node_ctl_rdata[NODE_W+:ROOT_EXT_W];
  end else begin : g_node_rdata
    assign rd0.node_rdata = node_rdata[0];
    assign rd0.root_rdata = '0;
    assign rd1.node_rdata = node_rdata[1];
    assign rd1.root_rdata = '0;
    assign ctl.node_rdata = node_ctl_rdata;
    assign ctl.root_rdata = '0;
  end

  // Run bank write enables and control copies
  for (genvar bank = 0; bank < RUN_BANKS; bank++) begin : g_run_bank
    logic bank_we;

    assign bank_we = ctl.run_en && ctl.run_we && ctl.run_wmask[bank];
    assign run_bank_we[bank] = bank_we;

    gr_ram_sp #(
        .WIDTH (RUN_W),
        .DEPTH (RUN_ROWS),
        .WR_LAT(RUN_WR_LAT[LEVEL]),
        .RD_LAT(RUN_CTL_RD_LAT[LEVEL])
    ) u_ctl (
        .clk  (clk),
        .rst  (rst[1%RESETS]),
        .en   (ctl.run_en && (!ctl.run_we || ctl.run_wmask[bank])),
        .we   (ctl.run_we),
        .addr (RUN_ROW_LEVEL_AW'(ctl.run_row)),
        .wdata(ctl.run_wdata[bank]),
        .rdata(ctl.run_rdata[bank])
    );
  end

  // Lane copies, two banks to a tile
  // Both banks of a pair are read when either is addressed. The lane keeps
  // only the bank it asked for, so the extra word is never used. Where the
  // level reads through several copies, pair p takes copies p * PAIR_COPIES
  // and up, one per cluster of its wrapper, and each copy checks that its
  // own address falls in the pair.
  for (genvar pair = 0; pair < RUN_PAIRS; pair++) begin : g_run_pair
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [PAIR_COPIES-1:0]                       pair_re;
      logic [PAIR_COPIES-1:0][RUN_ROW_LEVEL_AW-1:0] pair_raddr;

      for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_copy
        localparam int unsigned SOURCE = (RUN_COPIES > 1) ? pair * PAIR_COPIES + copy : 0;

        assign pair_re[copy] = run_en[lane][SOURCE] &&
            ((run_addr[lane][SOURCE][RUN_BANK_W-1:0] >> 1) == RUN_BANK_W'(pair));
        assign pair_raddr[copy] = run_addr[lane][SOURCE][RUN_BANK_W+:RUN_ROW_LEVEL_AW];
      end

      gr_ram_1r1w_pack #(
          .WIDTH      (RUN_W),
          .DEPTH      (RUN_ROWS),
          .BANKS      (2),
          .WR_LAT     (RUN_WR_LAT[LEVEL]),
          .READ_COPIES(PAIR_COPIES),
          .RD_LAT     (RUN_RD_LAT[LEVEL])
      ) u_ram (
          .clk  (clk),
          .rst  (rst[2%RESETS]),
          .we   (run_bank_we[2*pair+:2]),
          .waddr(RUN_ROW_LEVEL_AW'(ctl.run_row)),
          .wdata(ctl.run_wdata[2*pair+:2]),
          .re   (pair_re),
          .raddr(pair_raddr),
          .rdata(run_bank_rdata[lane][2*pair+:2])
      );
    end
  end

  // Steer the answering bank to each lane
  // The bank number moves with the read through the RAM's stages and holds,
  // like the read data, until the next read's data arrives. It follows the
  // first copy of the read.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_run_sel
    // The last stage's flag has no stage after it
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RUN_LAT-1:0]                 bank_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RUN_LAT-1:0][RUN_BANK_W-1:0] bank_q;

    always_ff @(posedge clk) begin
      if (rst[1%RESETS]) begin
        bank_valid <= '0;
      end else begin
        bank_valid <= RUN_LAT'({bank_valid, run_en[lane][0]});
      end
    end

    always_ff @(posedge clk) begin
      if (run_en[lane][0]) begin
        bank_q[0] <= run_addr[lane][0][RUN_BANK_W-1:0];
      end
      for (int stage = 1; stage < RUN_LAT; stage++) begin
        if (bank_valid[stage-1]) begin
          bank_q[stage] <= bank_q[stage-1];
        end
      end
    end

    assign run_bank_q[lane] = bank_q[RUN_LAT-1];
  end

  assign rd0.run_rdata = run_bank_rdata[0][run_bank_q[0]];
  assign rd1.run_rdata = run_bank_rdata[1][run_bank_q[1]];

endmodule
