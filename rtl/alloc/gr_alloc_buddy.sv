// Run block buddy allocator

module gr_alloc_buddy #(
    parameter int unsigned DEPTH     = 32768,
    parameter int unsigned MAX_ORDER = 8,
    parameter int unsigned ADDR_W    = 21,
    parameter int unsigned ORDER_W   = 4,
    parameter int unsigned RESETS    = 1
) (
    input  logic               clk,
    input  logic [RESETS-1:0]  rst,
    output logic               init_done,
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ORDER_W-1:0] alloc_order,
    input  logic               alloc_reserve,
    input  logic               alloc_split,
    output logic               done,
    output logic               done_ok,
    output logic [ ADDR_W-1:0] done_base,
    input  logic               free_valid,
    output logic               free_ready,
    input  logic [ ADDR_W-1:0] free_base,
    input  logic [ORDER_W-1:0] free_order,
    output logic [   ADDR_W:0] used,
    output logic [   ADDR_W:0] reserve_words,
    output logic               busy
);

  // Memory is split into chunks of one largest block, and every buddy pair
  // lies inside one chunk. A chunk map holds the free bits of all orders.
  localparam int unsigned ORDERS = MAX_ORDER + 1;
  localparam int unsigned CHUNK = 1 << MAX_ORDER;
  localparam int unsigned CHUNKS = DEPTH / CHUNK;
  localparam int unsigned CHUNK_AW = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned OFFSET_W = (MAX_ORDER > 0) ? MAX_ORDER : 1;
  localparam int unsigned MAP_W = 2 * CHUNK - 1;

  // The chunk map is banked by 256 chunks, two tile rows of the ASAP7
  // register file. Each bank has its own address register, and each group
  // of eight banks its own copy of the write data, so that no register
  // drives more than 16 tiles.
  localparam int unsigned BANK_LIMIT = 256;
  localparam int unsigned MAP_BANKS = (CHUNKS + BANK_LIMIT - 1) / BANK_LIMIT;
  localparam int unsigned BANK_DEPTH = (MAP_BANKS > 1) ? BANK_LIMIT : CHUNKS;
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned BANK_W = (MAP_BANKS > 1) ? $clog2(MAP_BANKS) : 1;
  localparam int unsigned GROUP_BANKS = 8;
  localparam int unsigned WRITE_GROUPS = (MAP_BANKS + GROUP_BANKS - 1) / GROUP_BANKS;

  // Availability words hold one bit per chunk and order, and a summary
  // flop per word and order says which words have any bit set.
  localparam int unsigned AVAIL_W = (CHUNKS < 64) ? CHUNKS : 64;
  localparam int unsigned AVAIL_WORDS = CHUNKS / AVAIL_W;
  localparam int unsigned AVAIL_AW = (AVAIL_WORDS > 1) ? $clog2(AVAIL_WORDS) : 1;
  localparam int unsigned SLOT_W = (AVAIL_W > 1) ? $clog2(AVAIL_W) : 1;
  localparam int unsigned CNT_W = ADDR_W + 1;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned SWEEP = (BANK_DEPTH > AVAIL_WORDS) ? BANK_DEPTH : AVAIL_WORDS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP + 1);

  // Spread the reset copies over the register groups
  // Four copies reset the control registers, and one more resets every two
  // map banks and every RESET_LOADS summary flops.
  localparam int unsigned BANK_RESET = 4;
  localparam int unsigned SUMMARY_RESET = BANK_RESET + (MAP_BANKS + 1) / 2;
  localparam int unsigned GROUP_RESETS = gr_pkg::buddy_resets(DEPTH, MAX_ORDER);

  logic [GROUP_RESETS-1:0] group_rst;

  for (genvar group = 0; group < GROUP_RESETS; group++) begin : g_group_rst
    assign group_rst[group] = rst[group%RESETS];
  end

  typedef logic [ORDERS-1:0][AVAIL_W-1:0] avail_t;

  typedef enum logic [3:0] {
    ST_INIT_LOAD,
    ST_INIT,
    ST_IDLE,
    ST_PICK,
    ST_AVAIL,
    ST_SELECT,
    ST_READ,
    ST_CHUNK,
    ST_FIND,
    ST_SPLIT,
    ST_FREE_READ,
    ST_FREE_WAIT,
    ST_MERGE,
    ST_UPDATE,
    ST_WRITE,
    ST_RESERVE
  } state_e;

  // Bit position of order `order`, block `index` in the chunk map
  function automatic int unsigned map_bit(input int unsigned order, input int unsigned index);
    return 2 * CHUNK - 2 * (CHUNK >> order) + index;
  endfunction

  state_e                                             state_q;
  logic                                               is_alloc_q;
  logic                                               refill_q;
  logic                                               refilled_q;
  logic                                               reserve_q;
  logic                                               split_q;
  logic   [             ORDER_W-1:0]                  order_q;
  logic   [             ORDER_W-1:0]                  found_q;
  logic   [            AVAIL_AW-1:0]                  word_q;
  logic   [              SLOT_W-1:0]                  slot_q;
  logic   [            OFFSET_W-1:0]                  offset_q;
  logic   [               MAP_W-1:0]                  map_q;
  avail_t                                             avail_q;
  logic   [              ORDERS-1:0][AVAIL_WORDS-1:0] summary_q;
  logic   [             SWEEP_W-1:0]                  sweep_q;
  logic   [               CNT_W-1:0]                  used_q;

  // Delete reserve, one block of every order
  logic   [              ORDERS-1:0]                  reserve_valid_q;
  logic   [              ORDERS-1:0][     ADDR_W-1:0] reserve_base_q;
  logic   [              ORDERS-1:0]                  blocked_q;
  logic   [              ORDERS-1:0]                  short_orders;
  logic                                               refill_wanted;
  logic   [             ORDER_W-1:0]                  refill_order;
  logic                                               start_refill;
  logic                                               source_found;
  logic   [             ORDER_W-1:0]                  source_order;
  logic                                               source_found_q;
  logic   [             ORDER_W-1:0]                  source_q;
  logic   [             ORDER_W-1:0]                  order_index;
  logic                                               stash_free;

  // Chunk map banks
  logic   [           MAP_BANKS-1:0][    BANK_AW-1:0] bank_addr_q;
  logic   [              BANK_W-1:0]                  bank_sel_q;
  logic   [        WRITE_GROUPS-1:0][      MAP_W-1:0] map_wdata_q;
  logic   [           MAP_BANKS-1:0][      MAP_W-1:0] bank_rdata;
  logic   [           MAP_BANKS-1:0]                  bank_re;
  logic   [           MAP_BANKS-1:0]                  bank_we;
  logic   [               MAP_W-1:0]                  map_rdata;
  logic   [            CHUNK_AW-1:0]                  next_chunk;
  logic                                               load_chunk;

  avail_t                                             avail_rdata;
  logic                                               avail_re;
  logic   [            AVAIL_AW-1:0]                  avail_raddr;
  logic                                               avail_we;
  logic   [            AVAIL_AW-1:0]                  avail_waddr;
  avail_t                                             avail_wdata;

  logic                                               fifo_valid;
  logic                                               fifo_pop;
  logic   [      ADDR_W+ORDER_W-1:0]                  fifo_data;
  // Only the queue's valid flag is used, so its count is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(FIFO_DEPTH+1)-1:0]                  fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [              ADDR_W-1:0]                  head_base;
  logic   [             ORDER_W-1:0]                  head_order;
  logic                                               take_alloc;
  logic                                               take_free;

  logic                                               pick_found;
  logic   [             ORDER_W-1:0]                  pick_order;
  logic   [            AVAIL_AW-1:0]                  pick_word;
  logic                                               pick_ok;
  logic   [              SLOT_W-1:0]                  select_slot;
  logic   [            OFFSET_W-1:0]                  find_offset;
  logic   [               MAP_W-1:0]                  split_map;
  logic   [               MAP_W-1:0]                  merge_map;
  logic   [             ORDER_W-1:0]                  merge_order;
  logic   [            OFFSET_W-1:0]                  buddy_free;
  avail_t                                             update_avail;
  logic   [               MAP_W-1:0]                  init_map;
  avail_t                                             init_avail;
  logic   [            CHUNK_AW-1:0]                  chunk_index;
  logic   [               CNT_W-1:0]                  block_words;
  logic   [               CNT_W-1:0]                  head_words;

  // Queue frees so that reclamation does not wait on an allocation
  gr_fifo #(
      .WIDTH(ADDR_W + ORDER_W),
      .DEPTH(FIFO_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst      (group_rst[2]),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  ({free_base, free_order}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  assign head_base = fifo_data[ORDER_W+:ADDR_W];
  assign head_order = fifo_data[ORDER_W-1:0];
  assign init_done = (state_q != ST_INIT_LOAD) && (state_q != ST_INIT);
  assign used = used_q;
  assign block_words = CNT_W'(1) << order_q;
  assign head_words = CNT_W'(1) << head_order;
  assign chunk_index = CHUNK_AW'({word_q, slot_q});

  // Refill one short reserve order at a time, at most once ahead of each request
  assign short_orders = ~reserve_valid_q;
  assign refill_wanted = (short_orders & ~blocked_q) != '0;

  always_comb begin
    refill_order = '0;
    for (int order = MAX_ORDER; order >= 0; order--) begin
      if (short_orders[order] && !blocked_q[order]) begin
        refill_order = ORDER_W'(order);
      end
    end
  end

  assign start_refill = (state_q == ST_IDLE) && refill_wanted && !fifo_valid &&
      !(alloc_valid && refilled_q);
  assign alloc_ready = (state_q == ST_IDLE) && !start_refill;
  assign take_alloc = alloc_valid && alloc_ready;
  assign take_free = (state_q == ST_IDLE) && !alloc_valid && fifo_valid;
  assign fifo_pop = take_free;
  assign stash_free = (32'(head_order) <= MAX_ORDER) && short_orders[head_order];
  assign order_index = (32'(order_q) <= MAX_ORDER) ? order_q : '0;

  // Find the smallest reserve block that holds the request
  always_comb begin
    source_found = 1'b0;
    source_order = '0;
    for (int order = MAX_ORDER; order >= 0; order--) begin
      if ((32'(order) >= 32'(order_q)) && (split_q || (32'(order) == 32'(order_q))) &&
          reserve_valid_q[order]) begin
        source_found = 1'b1;
        source_order = ORDER_W'(order);
      end
    end
  end
  assign busy = (state_q != ST_IDLE) || fifo_valid || refill_wanted;

  // Sum the reserve held
  always_comb begin
    reserve_words = '0;
    for (int order = 0; order <= MAX_ORDER; order++) begin
      if (reserve_valid_q[order]) begin
        reserve_words = reserve_words + (CNT_W'(1) << order);
      end
    end
  end

  // Chunk map banks with registered addresses
  for (genvar bank = 0; bank < MAP_BANKS; bank++) begin : g_bank
    localparam int unsigned ROWS = (bank == MAP_BANKS - 1) ? CHUNKS - bank * BANK_DEPTH :
        BANK_DEPTH;
    localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;

    assign bank_re[bank] = (state_q == ST_READ || state_q == ST_FREE_READ) &&
        (bank_sel_q == BANK_W'(bank));
    assign bank_we[bank] = ((state_q == ST_INIT) && (32'(sweep_q) < ROWS)) ||
        ((state_q == ST_WRITE) && (bank_sel_q == BANK_W'(bank)));

    gr_ram_1r1w #(
        .WIDTH(MAP_W),
        .DEPTH(ROWS)
    ) u_map (
        .clk  (clk),
        .rst  (group_rst[BANK_RESET+bank/2]),
        .we   (bank_we[bank]),
        .waddr(ROW_AW'(bank_addr_q[bank])),
        .wdata(map_wdata_q[bank/GROUP_BANKS]),
        .re   (bank_re[bank]),
        .raddr(ROW_AW'(bank_addr_q[bank])),
        .rdata(bank_rdata[bank])
    );
  end

  assign map_rdata = bank_rdata[bank_sel_q];

  gr_ram_1r1w #(
      .WIDTH(ORDERS * AVAIL_W),
      .DEPTH(AVAIL_WORDS)
  ) u_avail (
      .clk  (clk),
      .rst  (group_rst[2]),
      .we   (avail_we),
      .waddr(avail_waddr),
      .wdata(avail_wdata),
      .re   (avail_re),
      .raddr(avail_raddr),
      .rdata(avail_rdata)
  );

  // Build the reset images of a chunk map and an availability word
  always_comb begin
    init_map = '0;
    init_map[map_bit(MAX_ORDER, 0)] = 1'b1;
    init_avail = '0;
    init_avail[MAX_ORDER] = '1;
  end

  // Pick the smallest order at or above the request that has a free block
  always_comb begin
    pick_found = 1'b0;
    pick_order = '0;
    pick_word  = '0;
    for (int order = MAX_ORDER; order >= 0; order--) begin
      if ((32'(order) >= 32'(order_q)) && (summary_q[order] != '0)) begin
        pick_found = 1'b1;
        pick_order = ORDER_W'(order);
      end
    end
    for (int word = AVAIL_WORDS - 1; word >= 0; word--) begin
      if (summary_q[pick_order][word]) begin
        pick_word = AVAIL_AW'(word);
      end
    end
    pick_ok = pick_found && (32'(order_q) <= MAX_ORDER);
  end

  // Find the first chunk and the first block of the chosen order
  always_comb begin
    select_slot = '0;
    for (int slot = AVAIL_W - 1; slot >= 0; slot--) begin
      if (avail_q[found_q][slot]) begin
        select_slot = SLOT_W'(slot);
      end
    end
    find_offset = '0;
    for (int order = 0; order <= MAX_ORDER; order++) begin
      for (int index = (CHUNK >> order) - 1; index >= 0; index--) begin
        if ((32'(found_q) == 32'(order)) && map_q[map_bit(order, index)]) begin
          find_offset = OFFSET_W'(index << order);
        end
      end
    end
  end

  // Split the found block down to the requested order
  always_comb begin
    split_map = map_q;
    split_map[map_bit(32'(found_q), 32'(offset_q)>>found_q)] = 1'b0;
    for (int order = 0; order < MAX_ORDER; order++) begin
      if ((32'(order) >= 32'(order_q)) && (32'(order) < 32'(found_q))) begin
        split_map[map_bit(order, (32'(offset_q)>>order)|1)] = 1'b1;
      end
    end
  end

  // Merge the freed block with free buddies up to the chunk size
  // The block's index at every order is its offset shifted down, so all
  // buddy bits are read in parallel and only a prefix AND is serial.
  always_comb begin
    logic merging;
    merge_map = map_q;
    merge_order = order_q;
    merging = 1'b1;
    for (int order = 0; order < MAX_ORDER; order++) begin
      buddy_free[order] = map_q[map_bit(order, (32'(offset_q)>>order)^1)];
    end
    for (int order = 0; order < MAX_ORDER; order++) begin
      if (32'(order) >= 32'(order_q)) begin
        merging = merging && buddy_free[order];
        if (merging) begin
          merge_map[map_bit(order, (32'(offset_q)>>order)^1)] = 1'b0;
          merge_order = ORDER_W'(order + 1);
        end
      end
    end
    merge_map[map_bit(32'(merge_order), 32'(offset_q)>>merge_order)] = 1'b1;
  end

  // Refresh the chunk's availability bits from its new map
  always_comb begin
    update_avail = avail_q;
    for (int order = 0; order <= MAX_ORDER; order++) begin
      update_avail[order][slot_q] = 1'b0;
      for (int index = 0; index < (CHUNK >> order); index++) begin
        if (map_q[map_bit(order, index)]) begin
          update_avail[order][slot_q] = 1'b1;
        end
      end
    end
  end

  // Choose the chunk of the next map access
  assign load_chunk = (state_q == ST_SELECT) || (take_free && !stash_free);
  assign next_chunk = (state_q == ST_SELECT) ? CHUNK_AW'({word_q, select_slot}) :
      CHUNK_AW'(head_base >> MAX_ORDER);

  // Select the bank of the chunk
  always_ff @(posedge clk) begin
    if (group_rst[2]) begin
      bank_sel_q <= '0;
    end else if ((state_q != ST_INIT) && load_chunk) begin
      bank_sel_q <= (MAP_BANKS > 1) ? BANK_W'(32'(next_chunk) >> BANK_AW) : '0;
    end
  end

  // Copy the chunk address into every bank register
  // Each pair of bank registers takes its own reset copy, applied last.
  always_ff @(posedge clk) begin
    if (state_q == ST_INIT) begin
      for (int bank = 0; bank < MAP_BANKS; bank++) begin
        bank_addr_q[bank] <= bank_addr_q[bank] + 1'b1;
      end
    end else if (load_chunk) begin
      for (int bank = 0; bank < MAP_BANKS; bank++) begin
        bank_addr_q[bank] <= BANK_AW'(next_chunk);
      end
    end
    for (int bank = 0; bank < MAP_BANKS; bank++) begin
      if (group_rst[BANK_RESET+bank/2]) begin
        bank_addr_q[bank] <= '0;
      end
    end
  end

  // Copy the write data into every group register
  always_ff @(posedge clk) begin
    if (state_q == ST_INIT_LOAD) begin
      for (int group = 0; group < WRITE_GROUPS; group++) begin
        map_wdata_q[group] <= init_map;
      end
    end else if (state_q == ST_UPDATE) begin
      for (int group = 0; group < WRITE_GROUPS; group++) begin
        map_wdata_q[group] <= map_q;
      end
    end
  end

  // Drive the availability RAM
  always_comb begin
    avail_re = 1'b0;
    avail_raddr = word_q;
    avail_we = 1'b0;
    avail_waddr = word_q;
    avail_wdata = avail_q;
    case (state_q)
      ST_INIT: begin
        avail_we = (32'(sweep_q) < AVAIL_WORDS);
        avail_waddr = AVAIL_AW'(sweep_q);
        avail_wdata = init_avail;
      end
      ST_PICK: begin
        avail_re = pick_ok;
        avail_raddr = pick_word;
      end
      ST_FREE_READ: avail_re = 1'b1;
      ST_WRITE: avail_we = 1'b1;
      default: ;
    endcase
  end

  // Sequence one allocation, refill or free at a time
  always_ff @(posedge clk) begin
    if (group_rst[0]) begin
      state_q <= ST_INIT_LOAD;
      sweep_q <= '0;
      done <= 1'b0;
      done_ok <= 1'b0;
      is_alloc_q <= 1'b0;
      refill_q <= 1'b0;
      refilled_q <= 1'b0;
      source_found_q <= 1'b0;
      blocked_q <= '0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_INIT_LOAD: state_q <= ST_INIT;
        ST_INIT: begin
          sweep_q <= sweep_q + 1'b1;
          if (32'(sweep_q) == SWEEP - 1) begin
            state_q <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (start_refill) begin
            is_alloc_q <= 1'b1;
            refill_q <= 1'b1;
            refilled_q <= 1'b1;
            state_q <= ST_PICK;
          end else if (take_alloc) begin
            is_alloc_q <= 1'b1;
            refill_q <= 1'b0;
            refilled_q <= 1'b0;
            state_q <= ST_PICK;
          end else if (take_free && !stash_free) begin
            is_alloc_q <= 1'b0;
            refill_q <= 1'b0;
            blocked_q <= '0;
            state_q <= ST_FREE_READ;
          end
        end

        // Allocate from the free structure, or hand a delete its reserve block
        ST_PICK: begin
          source_found_q <= reserve_q && source_found;
          if (pick_ok) begin
            state_q <= ST_AVAIL;
          end else if (refill_q) begin
            blocked_q[order_index] <= 1'b1;
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_RESERVE;
          end
        end

        // Hand a delete the low end of the smallest reserve block that holds
        // it. A larger block is split and its upper buddies fill the empty
        // orders below it, because a tail block can have the order of its head.
        // Splitting waits until limbo is empty, so that a reclaimed block of
        // the exact order refills the reserve first.
        ST_RESERVE: begin
          done <= 1'b1;
          done_ok <= source_found_q;
          state_q <= ST_IDLE;
        end
        ST_AVAIL: state_q <= ST_SELECT;
        ST_SELECT: state_q <= ST_READ;
        ST_READ: state_q <= ST_CHUNK;
        ST_CHUNK: state_q <= ST_FIND;
        ST_FIND: state_q <= ST_SPLIT;
        ST_SPLIT: state_q <= ST_UPDATE;

        // Return a block
        ST_FREE_READ: state_q <= ST_FREE_WAIT;
        ST_FREE_WAIT: state_q <= ST_MERGE;
        ST_MERGE: state_q <= ST_UPDATE;

        // Write the chunk back
        ST_UPDATE: state_q <= ST_WRITE;
        ST_WRITE: begin
          if (!refill_q && is_alloc_q) begin
            done <= 1'b1;
            done_ok <= 1'b1;
          end
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Latch the request and the words of the chunk in flight
  // They take no reset term, so that the reset copy of the sequencer reaches
  // no hold logic. Every step writes them before it reads them.
  always_ff @(posedge clk) begin
    case (state_q)
      ST_IDLE: begin
        if (start_refill) begin
          reserve_q <= 1'b0;
          split_q <= 1'b0;
          order_q <= refill_order;
        end else if (take_alloc) begin
          order_q <= alloc_order;
          reserve_q <= alloc_reserve;
          split_q <= alloc_split;
        end else if (take_free && !stash_free) begin
          order_q <= head_order;
          offset_q <= OFFSET_W'(head_base);
          word_q <= AVAIL_AW'(32'(head_base) >> (MAX_ORDER + SLOT_W));
          slot_q <= SLOT_W'(head_base >> MAX_ORDER);
        end
      end
      ST_PICK: begin
        found_q <= pick_order;
        word_q <= pick_word;
        source_q <= source_order;
      end
      ST_AVAIL: avail_q <= avail_rdata;
      ST_SELECT: slot_q <= select_slot;
      ST_CHUNK: map_q <= map_rdata;
      ST_FIND: offset_q <= find_offset;
      ST_SPLIT: map_q <= split_map;
      ST_FREE_WAIT: begin
        map_q   <= map_rdata;
        avail_q <= avail_rdata;
      end
      ST_MERGE: map_q <= merge_map;
      ST_UPDATE: avail_q <= update_avail;
      default: ;
    endcase
  end

  // Count the words in use and mark the reserve blocks held
  always_ff @(posedge clk) begin
    if (group_rst[1]) begin
      used_q <= '0;
      reserve_valid_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (!start_refill && !take_alloc && take_free && stash_free) begin
            reserve_valid_q[head_order] <= 1'b1;
            used_q <= used_q - head_words;
          end
        end
        ST_RESERVE: begin
          if (source_found_q) begin
            reserve_valid_q[source_q] <= 1'b0;
            for (int order = 0; order < MAX_ORDER; order++) begin
              if ((32'(order) >= 32'(order_q)) && (32'(order) < 32'(source_q))) begin
                reserve_valid_q[order] <= 1'b1;
              end
            end
            used_q <= used_q + block_words;
          end
        end
        ST_WRITE: begin
          if (refill_q) begin
            reserve_valid_q[order_index] <= 1'b1;
          end else if (is_alloc_q) begin
            used_q <= used_q + block_words;
          end else begin
            used_q <= used_q - block_words;
          end
        end
        default: ;
      endcase
    end
  end

  // Keep the base of each reserve block
  always_ff @(posedge clk) begin
    case (state_q)
      ST_IDLE: begin
        if (!start_refill && !take_alloc && take_free && stash_free) begin
          reserve_base_q[head_order] <= head_base;
        end
      end
      ST_RESERVE: begin
        if (source_found_q) begin
          for (int order = 0; order < MAX_ORDER; order++) begin
            if ((32'(order) >= 32'(order_q)) && (32'(order) < 32'(source_q))) begin
              reserve_base_q[order] <= reserve_base_q[source_q] | (ADDR_W'(1) << order);
            end
          end
        end
      end
      ST_WRITE: begin
        if (refill_q) begin
          reserve_base_q[order_index] <= ADDR_W'({chunk_index, offset_q});
        end
      end
      default: ;
    endcase
  end

  // Return the base of the block handed out
  always_ff @(posedge clk) begin
    if (group_rst[3]) begin
      done_base <= '0;
    end else if (state_q == ST_RESERVE) begin
      done_base <= reserve_base_q[source_q];
    end else if ((state_q == ST_WRITE) && !refill_q && is_alloc_q) begin
      done_base <= ADDR_W'({chunk_index, offset_q});
    end
  end

  // Mark the words that have a free block of each order
  // Every RESET_LOADS summary flops take their own reset copy, applied last.
  always_ff @(posedge clk) begin
    if (state_q == ST_WRITE) begin
      for (int order = 0; order <= MAX_ORDER; order++) begin
        summary_q[order][word_q] <= (avail_q[order] != '0);
      end
    end
    for (int order = 0; order <= MAX_ORDER; order++) begin
      for (int word = 0; word < AVAIL_WORDS; word++) begin
        if (group_rst[SUMMARY_RESET+(order*AVAIL_WORDS+word)/gr_pkg::RESET_LOADS]) begin
          summary_q[order][word] <= (order == MAX_ORDER);
        end
      end
    end
  end

endmodule
