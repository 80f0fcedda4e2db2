// Allocator model with capacity limits

module tb_build_alloc
  import gr_pkg::*;
(
    input logic             clk,
    input logic             rst,
          gr_alloc_if.alloc alloc
);

  // Test knobs
  int node_limit[LEVELS];
  int run_limit[LEVELS];
  int retire_bound;
  int limbo_cycles;
  int errors;

  // Occupancy, limbo included
  int node_used[LEVELS];
  int run_used[LEVELS];
  int node_next[LEVELS];
  int run_next[LEVELS];
  int node_free[LEVELS][$];
  int run_free[LEVELS][MAX_ORDER+1][$];

  // Live blocks, keyed by kind, level and address
  int live[longint];

  // Blocks of the current command
  blk_t cmd_blocks[$];
  blk_t retire_list[$];
  blk_t limbo[$];
  int limbo_timer[$];

  int node_delay;
  int run_delay;
  int grant_delay;
  int abort_delay;
  logic ready_random;

  function automatic longint key_of(blk_t blk);
    return (longint'(blk.kind) << 40) | (longint'(blk.level) << 32) | longint'(blk.addr);
  endfunction

  function automatic void release_block(blk_t blk);
    live.delete(key_of(blk));
    if (blk.kind == BLK_NODE) begin
      node_used[blk.level]--;
      node_free[blk.level].push_back(int'(blk.addr));
    end else begin
      run_used[blk.level] -= (1 << blk.order);
      run_free[blk.level][blk.order].push_back(int'(blk.addr));
    end
  endfunction

  // Free the words skipped to align a new block, largest aligned pieces first
  function automatic void free_gap(int level, int first, int limit);
    int word;
    word = first;
    while (word < limit) begin
      int order;
      order = 0;
      while (order < MAX_ORDER && word % (2 << order) == 0 && word + (2 << order) <= limit) begin
        order++;
      end
      run_free[level][order].push_back(word);
      word += 1 << order;
    end
  endfunction

  function automatic void reset_state();
    for (int level = 0; level < LEVELS; level++) begin
      node_used[level] = 0;
      run_used[level]  = 0;
      node_next[level] = 0;
      run_next[level]  = 0;
      node_free[level].delete();
      for (int order = 0; order <= MAX_ORDER; order++) begin
        run_free[level][order].delete();
      end
    end
    live.delete();
    cmd_blocks.delete();
    retire_list.delete();
    limbo.delete();
    limbo_timer.delete();
  endfunction

  initial begin
    for (int level = 0; level < LEVELS; level++) begin
      node_limit[level] = 1 << 30;
      run_limit[level]  = 1 << 30;
    end
    retire_bound = 1 << 30;
    limbo_cycles = 40;
    errors = 0;
  end

  assign alloc.limbo_empty  = (limbo.size() == 0);
  assign alloc.retire_full  = (retire_list.size() >= retire_bound);
  assign alloc.retire_ready = ready_random && !alloc.retire_full && !alloc.publish_req;

  always @(posedge clk) begin
    alloc.node_ack <= 1'b0;
    alloc.run_ack <= 1'b0;
    alloc.publish_grant <= 1'b0;
    alloc.abort_done <= 1'b0;
    ready_random <= ($urandom_range(3) != 0);
    if (rst) begin
      reset_state();
      node_delay  = 0;
      run_delay   = 0;
      grant_delay = 0;
      abort_delay = 0;
      ready_random <= 1'b0;
    end else begin
      // Reclaim limbo
      for (int item = 0; item < limbo_timer.size(); item++) begin
        limbo_timer[item]--;
      end
      while (limbo.size() != 0 && limbo_timer[0] <= 0) begin
        release_block(limbo.pop_front());
        void'(limbo_timer.pop_front());
      end

      if (alloc.start) begin
        cmd_blocks.delete();
        retire_list.delete();
      end

      // Node allocation
      if (alloc.node_req && !alloc.node_ack) begin
        if (node_delay == 0) begin
          node_delay = 1 + $urandom_range(2);
        end else if (--node_delay == 0) begin
          blk_t blk;
          int   level;
          level = int'(alloc.node_level);
          alloc.node_ack <= 1'b1;
          if (node_used[level] >= node_limit[level]) begin
            alloc.node_ok <= 1'b0;
            alloc.node_index <= 'x;
          end else begin
            int index;
            if (node_free[level].size() != 0) begin
              index = node_free[level].pop_back();
            end else begin
              index = node_next[level]++;
            end
            blk = '{kind: BLK_NODE, level: alloc.node_level, order: '0, addr: RUN_AW'(index)};
            node_used[level]++;
            live[key_of(blk)] = 1;
            cmd_blocks.push_back(blk);
            alloc.node_ok <= 1'b1;
            alloc.node_index <= NODE_AW'(index);
          end
        end
      end

      // Run block allocation
      if (alloc.run_req && !alloc.run_ack) begin
        if (run_delay == 0) begin
          run_delay = 1 + $urandom_range(2);
        end else if (--run_delay == 0) begin
          blk_t blk;
          int   level;
          int   order;
          int   size;
          level = int'(alloc.run_level);
          order = int'(alloc.run_order);
          size  = 1 << order;
          alloc.run_ack <= 1'b1;
          if (run_used[level] + size > run_limit[level]) begin
            alloc.run_ok   <= 1'b0;
            alloc.run_base <= 'x;
          end else begin
            int base;
            if (run_free[level][order].size() != 0) begin
              base = run_free[level][order].pop_back();
            end else begin
              base = (run_next[level] + size - 1) / size * size;
              free_gap(level, run_next[level], base);
              run_next[level] = base + size;
            end
            blk = '{
                kind: BLK_RUN,
                level: alloc.run_level,
                order: alloc.run_order,
                addr: RUN_AW'(base)
            };
            run_used[level] += size;
            live[key_of(blk)] = order;
            cmd_blocks.push_back(blk);
            alloc.run_ok   <= 1'b1;
            alloc.run_base <= RUN_AW'(base);
          end
        end
      end

      // Replaced blocks
      if (alloc.retire_valid && alloc.retire_ready) begin
        blk_t blk;
        blk = alloc.retire_blk;
        if (!live.exists(key_of(blk))) begin
          $display("ALLOC ERROR: retire of a block that is not live: kind %0d level %0d addr %0d",
                   blk.kind, blk.level, blk.addr);
          errors++;
        end else if (blk.kind == BLK_RUN && live[key_of(blk)] != int'(blk.order)) begin
          $display(
              "ALLOC ERROR: retire of run block %0d at level %0d with order %0d, allocated %0d",
              blk.addr, blk.level, blk.order, live[key_of(blk)]);
          errors++;
        end
        foreach (retire_list[item]) begin
          if (retire_list[item] == blk) begin
            $display("ALLOC ERROR: block retired twice in one command");
            errors++;
          end
        end
        retire_list.push_back(blk);
      end

      // Publish
      if (alloc.publish_req && !alloc.publish_grant) begin
        if (grant_delay == 0) begin
          grant_delay = 1 + $urandom_range(3);
        end else if (--grant_delay == 0) begin
          alloc.publish_grant <= 1'b1;
          foreach (retire_list[item]) begin
            limbo.push_back(retire_list[item]);
            limbo_timer.push_back(limbo_cycles);
          end
          retire_list.delete();
          cmd_blocks.delete();
        end
      end

      // Roll back
      if (alloc.abort && !alloc.abort_done) begin
        if (abort_delay == 0) begin
          abort_delay = 1 + $urandom_range(3);
        end else if (--abort_delay == 0) begin
          alloc.abort_done <= 1'b1;
          foreach (cmd_blocks[item]) begin
            release_block(cmd_blocks[item]);
          end
          cmd_blocks.delete();
          retire_list.delete();
        end
      end
    end
  end

endmodule
