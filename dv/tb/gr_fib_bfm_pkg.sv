// Bus-functional models

package gr_fib_bfm_pkg;

  import gr_fib_tb_pkg::*;

  // Seeded generator, one per model, so streams do not shift with thread order
  class random_source;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    function logic [127:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // Key source with rate control, bursts and idle gaps
  class key_source;
    virtual gr_fib_stream_if #(KEY_BITS) vif;
    random_source random;
    key_data_t queue[$];
    int unsigned valid_percent;
    int unsigned burst_max;
    int unsigned gap_max;
    int unsigned burst_left;
    int unsigned gap_left;
    bit holding;
    longint sent;

    function new(virtual gr_fib_stream_if #(KEY_BITS) vif, int unsigned seed);
      this.vif = vif;
      random = new(seed);
      valid_percent = 100;
      burst_max = 0;
      gap_max = 0;
      burst_left = 0;
      gap_left = 0;
      holding = 0;
    endfunction

    function void set_rate(int unsigned valid_percent, int unsigned burst_max,
                           int unsigned gap_max);
      this.valid_percent = valid_percent;
      this.burst_max = burst_max;
      this.gap_max = gap_max;
    endfunction

    function void flush();
      queue.delete();
      holding = 0;
    endfunction

    function bit busy();
      return queue.size() != 0 || holding;
    endfunction

    function bit offer_now();
      if (burst_max == 0) return random.percent(valid_percent);
      if (burst_left != 0) begin
        burst_left--;
        return 1;
      end
      if (gap_left != 0) begin
        gap_left--;
        return 0;
      end
      burst_left = random.below(burst_max) + 1;
      gap_left   = random.below(gap_max + 1);
      burst_left--;
      return 1;
    endfunction

    task run();
      vif.tvalid = 0;
      vif.tdata  = '0;
      vif.tlast  = 1;
      forever begin
        @(negedge vif.clk);
        if (holding && vif.fire) begin
          void'(queue.pop_front());
          holding = 0;
          sent++;
        end
        if (holding) begin
          continue;
        end
        if (queue.size() != 0 && offer_now()) begin
          vif.tdata = queue[0];
          vif.tvalid = 1;
          holding = 1;
        end else vif.tvalid = 0;
      end
    endtask
  endclass

  // Stream sink with random and long backpressure
  class stream_sink;
    virtual gr_fib_stream_if #(128) vif;
    random_source random;
    int unsigned ready_percent;
    int unsigned stall_percent_per_mille;
    int unsigned stall_max;
    int unsigned stall_left;
    bit paused;

    function new(virtual gr_fib_stream_if #(128) vif, int unsigned seed);
      this.vif = vif;
      random = new(seed);
      ready_percent = 100;
      stall_percent_per_mille = 0;
      stall_max = 0;
      stall_left = 0;
      paused = 0;
    endfunction

    function void set_backpressure(int unsigned ready_percent, int unsigned stall_per_mille,
                                   int unsigned stall_max);
      this.ready_percent = ready_percent;
      this.stall_percent_per_mille = stall_per_mille;
      this.stall_max = stall_max;
    endfunction

    task run();
      vif.tready = 0;
      forever begin
        @(negedge vif.clk);
        if (paused) vif.tready = 0;
        else if (stall_left != 0) begin
          stall_left--;
          vif.tready = 0;
        end else if (stall_max != 0 && random.below(1000) < stall_percent_per_mille) begin
          stall_left = random.below(stall_max) + 1;
          vif.tready = 0;
        end else vif.tready = random.percent(ready_percent);
      end
    endtask
  endclass

  // Command source, one beat per transfer with optional gaps between beats
  class command_source;
    virtual gr_fib_stream_if #(BEAT_BITS) vif;
    random_source random;
    beat_t beats[$];
    bit lasts[$];
    int unsigned valid_percent;
    bit holding;
    logic [15:0] next_tag;
    longint beats_sent;

    function new(virtual gr_fib_stream_if #(BEAT_BITS) vif, int unsigned seed);
      this.vif = vif;
      random = new(seed);
      valid_percent = 100;
      holding = 0;
      next_tag = 16'h0100;
    endfunction

    function logic [15:0] tag();
      next_tag++;
      return next_tag;
    endfunction

    function void flush();
      beats.delete();
      lasts.delete();
      holding = 0;
    endfunction

    function bit busy();
      return beats.size() != 0 || holding;
    endfunction

    function void push(beat_t beat, bit last);
      beats.push_back(beat);
      lasts.push_back(last);
    endfunction

    // Command builders, each returning its tag
    function logic [15:0] route_add(logic [9:0] vrf, logic family, int unsigned length,
                                    logic [127:0] prefix, target_t target);
      logic [15:0] command_tag;
      command_tag = tag();
      push(beat_route(OP_ROUTE_ADD, command_tag, vrf, family, 8'(length), target, 0), 0);
      push(prefix, 1);
      return command_tag;
    endfunction

    function logic [15:0] route_delete(logic [9:0] vrf, logic family, int unsigned length,
                                       logic [127:0] prefix, target_t covering,
                                       int unsigned covering_length);
      logic [15:0] command_tag;
      command_tag = tag();
      push(beat_route(
           OP_ROUTE_DELETE, command_tag, vrf, family, 8'(length), covering, 8'(covering_length)),
           0);
      push(prefix, 1);
      return command_tag;
    endfunction

    function logic [15:0] hop_write(logic [15:0] hop, logic [63:0] data);
      beat_t beat;
      logic [15:0] command_tag;
      command_tag = tag();
      beat = beat_head(OP_NEXT_HOP_WRITE, command_tag);
      beat[47:32] = hop;
      push(beat, 0);
      push({64'd0, data}, 1);
      return command_tag;
    endfunction

    function logic [15:0] bucket_write(logic [11:0] group, logic [6:0] bucket, logic [15:0] hop);
      beat_t beat;
      logic [15:0] command_tag;
      command_tag = tag();
      beat = beat_head(OP_BUCKET_WRITE, command_tag);
      beat[43:32] = group;
      beat[50:44] = bucket;
      beat[66:51] = hop;
      push(beat, 1);
      return command_tag;
    endfunction

    function logic [15:0] member(logic [7:0] opcode, logic [11:0] group, logic [15:0] hop,
                                 logic [15:0] new_hop);
      beat_t beat;
      logic [15:0] command_tag;
      command_tag = tag();
      beat = beat_head(opcode, command_tag);
      beat[43:32] = group;
      beat[59:44] = hop;
      if (opcode == OP_MEMBER_REPLACE) beat[75:60] = new_hop;
      push(beat, 1);
      return command_tag;
    endfunction

    function logic [15:0] barrier();
      logic [15:0] command_tag;
      command_tag = tag();
      push(beat_head(OP_BARRIER, command_tag), 1);
      return command_tag;
    endfunction

    function logic [15:0] acl_insert(acl_rule_t rule);
      beat_t beats[4];
      logic [15:0] command_tag;
      command_tag = tag();
      acl_insert_beats(command_tag, rule, beats);
      for (int i = 0; i < 4; i++) push(beats[i], i == 3);
      return command_tag;
    endfunction

    // One-beat ACL and counter commands: table in [36:32], identifier or tuple from bit 40
    function logic [15:0] acl_single(logic [7:0] opcode, logic [4:0] table_index,
                                     logic [19:0] field);
      beat_t beat;
      logic [15:0] command_tag;
      command_tag = tag();
      beat = beat_head(opcode, command_tag);
      beat[36:32] = table_index;
      if (opcode == OP_ACL_TUPLE) beat[59:40] = field;
      else beat[55:40] = field[15:0];
      push(beat, 1);
      return command_tag;
    endfunction

    // Raw command with a chosen beat count, for framing errors
    function logic [15:0] raw(logic [7:0] opcode, int unsigned count, beat_t head);
      logic [15:0] command_tag;
      command_tag = tag();
      head[7:0]   = opcode;
      head[23:8]  = command_tag;
      for (int i = 0; i < count; i++) push(i == 0 ? head : random.wide(), i == count - 1);
      return command_tag;
    endfunction

    task run();
      vif.tvalid = 0;
      vif.tdata  = '0;
      vif.tlast  = 0;
      forever begin
        @(negedge vif.clk);
        if (holding && vif.fire) begin
          void'(beats.pop_front());
          void'(lasts.pop_front());
          holding = 0;
          beats_sent++;
        end
        if (holding) continue;
        if (beats.size() != 0 && random.percent(valid_percent)) begin
          vif.tdata = beats[0];
          vif.tlast = lasts[0];
          vif.tvalid = 1;
          holding = 1;
        end else vif.tvalid = 0;
      end
    endtask
  endclass

  // Register master
  class axil_master;
    virtual gr_fib_axil_if vif;
    random_source random;
    int unsigned delay_max;

    function new(virtual gr_fib_axil_if vif, int unsigned seed);
      this.vif = vif;
      random = new(seed);
      delay_max = 2;
    endfunction

    task idle();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      vif.awaddr  = '0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
      vif.araddr  = '0;
    endtask

    task write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
               output logic [1:0] resp);
      bit address_done;
      bit data_done;
      int unsigned address_delay;
      int unsigned data_delay;
      address_done = 0;
      data_done = 0;
      address_delay = random.below(delay_max + 1);
      data_delay = random.below(delay_max + 1);
      @(negedge vif.clk);
      while (!address_done || !data_done) begin
        if (vif.aw_fire && vif.awvalid) begin
          address_done = 1;
          vif.awvalid  = 0;
        end
        if (vif.w_fire && vif.wvalid) begin
          data_done  = 1;
          vif.wvalid = 0;
        end
        if (!address_done && !vif.awvalid) begin
          if (address_delay == 0) begin
            vif.awaddr  = address;
            vif.awvalid = 1;
          end else address_delay--;
        end
        if (!data_done && !vif.wvalid) begin
          if (data_delay == 0) begin
            vif.wdata  = data;
            vif.wstrb  = strobe;
            vif.wvalid = 1;
          end else data_delay--;
        end
        if (!address_done || !data_done) @(negedge vif.clk);
      end
      vif.bready = random.percent(70);
      forever begin
        @(negedge vif.clk);
        if (vif.b_fire && vif.bready) break;
        vif.bready = random.percent(70);
      end
      resp = vif.bresp_q;
      vif.bready = 0;
    endtask

    task read(logic [11:0] address, output logic [31:0] data, output logic [1:0] resp);
      @(negedge vif.clk);
      vif.araddr  = address;
      vif.arvalid = 1;
      forever begin
        @(negedge vif.clk);
        if (vif.ar_fire) break;
      end
      vif.arvalid = 0;
      vif.rready  = random.percent(70);
      forever begin
        @(negedge vif.clk);
        if (vif.r_fire && vif.rready) break;
        vif.rready = random.percent(70);
      end
      data = vif.rdata_q;
      resp = vif.rresp_q;
      vif.rready = 0;
    endtask
  endclass

endpackage
