// RAM tree model and traffic

// The model and traffic classes share this package file
/* verilator lint_off DECLFILENAME */
package tb_ram_tree_pkg;

  // Every bank of a case fits one model word
  localparam int unsigned WORD_BITS = 128;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned PHASES = 7;

  typedef logic [WORD_BITS-1:0] word_t;

  typedef struct {
    bit          write;
    int unsigned write_address;
    int unsigned mask;
    bit          read;
    int unsigned read_address;
  } step_t;

  typedef struct {
    string       label;
    bit          single;
    int unsigned width;
    int unsigned depth;
    int unsigned banks;
    int unsigned groups;
    int unsigned clusters;
    int unsigned group_words;
    int unsigned cluster_groups;
    int unsigned write_latency;
    int unsigned read_latency;
    int unsigned cycles;
  } shape_t;

  // Random numbers of one case
  // Every case draws from a generator of its own, so that its traffic does
  // not depend on the order in which the simulator runs the cases.
  class case_random;
    int unsigned state;

    function new(input int unsigned seed);
      state = (seed == 0) ? 1 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Uniform from low to high
    function int unsigned range(input int unsigned high, input int unsigned low = 0);
      return low + next() % (high - low + 1);
    endfunction
  endclass

  // Flat array of the same latencies
  // A write presented in cycle t reaches the array at the edge that ends
  // cycle t + WR_LAT - 1. A read samples the array at the edge that ends
  // cycle t + min(RD_LAT, WR_LAT) - 1, before the write of that edge, and
  // its data shows from cycle t + RD_LAT until the next read's data.
  class flat_model;
    shape_t      shape;
    word_t       words         [];
    bit          known         [];
    int          last_write    [];

    bit          write_due     [SLOTS];
    int unsigned write_address [SLOTS];
    int unsigned write_mask    [SLOTS];
    word_t       write_data    [SLOTS];
    bit          sample_due    [SLOTS];
    int unsigned sample_address[SLOTS];
    int unsigned sample_cycle  [SLOTS];
    bit          data_due      [SLOTS];
    bit          data_known    [SLOTS];
    word_t       data_word     [SLOTS];
    int unsigned data_address  [SLOTS];
    int unsigned data_cycle    [SLOTS];

    word_t       held;
    bit          held_known;
    int unsigned held_address;
    int unsigned held_cycle;
    int unsigned reads;
    int          checks;
    int          errors;

    // Reads that sample a word in the edge of its write, or one to three edges after it
    int unsigned same_edge;
    int unsigned after_write   [1:3];

    function new(input shape_t setup);
      shape      = setup;
      words      = new[shape.depth];
      known      = new[shape.depth];
      last_write = new[shape.depth];
      foreach (known[address]) begin
        words[address]      = '0;
        known[address]      = 1'b0;
        last_write[address] = -1;
      end
      same_edge = 0;
      foreach (after_write[distance]) after_write[distance] = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        write_due[slot]  = 1'b0;
        sample_due[slot] = 1'b0;
        data_due[slot]   = 1'b0;
      end
      held_known = 1'b0;
      reads      = 0;
      checks     = 0;
      errors     = 0;
    endfunction

    function word_t bank_bits(input int unsigned mask);
      word_t bits = '0;
      word_t bank_ones = (word_t'(1) << shape.width) - 1;
      for (int bank = 0; bank < shape.banks; bank++) begin
        if (mask[bank]) bits |= bank_ones << (bank * shape.width);
      end
      return bits;
    endfunction

    // Take the requests of one cycle
    function void request(input int unsigned cycle, input step_t step, input word_t data);
      int unsigned sample_latency;
      sample_latency = (shape.read_latency < shape.write_latency) ? shape.read_latency : shape.write_latency;
      if (step.write) begin
        write_due[(cycle+shape.write_latency-1)%SLOTS]     = 1'b1;
        write_address[(cycle+shape.write_latency-1)%SLOTS] = step.write_address;
        write_mask[(cycle+shape.write_latency-1)%SLOTS]    = step.mask;
        write_data[(cycle+shape.write_latency-1)%SLOTS]    = data;
      end
      if (step.read) begin
        sample_due[(cycle+sample_latency-1)%SLOTS]     = 1'b1;
        sample_address[(cycle+sample_latency-1)%SLOTS] = step.read_address;
        sample_cycle[(cycle+sample_latency-1)%SLOTS]   = cycle;
      end
    endfunction

    // Apply the edge that ends one cycle, sampling before writing
    function void clock(input int unsigned cycle);
      if (sample_due[cycle%SLOTS]) begin
        int unsigned address = sample_address[cycle%SLOTS];
        int unsigned presented = sample_cycle[cycle%SLOTS];
        int distance = int'(cycle) - last_write[address];
        if (write_due[cycle%SLOTS] && (write_address[cycle%SLOTS] == address)) same_edge++;
        else if ((last_write[address] >= 0) && (distance <= 3)) after_write[distance]++;
        sample_due[cycle%SLOTS]                         = 1'b0;
        data_due[(presented+shape.read_latency)%SLOTS]     = 1'b1;
        data_known[(presented+shape.read_latency)%SLOTS]   = known[address];
        data_word[(presented+shape.read_latency)%SLOTS]    = words[address];
        data_address[(presented+shape.read_latency)%SLOTS] = address;
        data_cycle[(presented+shape.read_latency)%SLOTS]   = presented;
      end
      if (write_due[cycle%SLOTS]) begin
        int unsigned address = write_address[cycle%SLOTS];
        word_t bits = bank_bits(write_mask[cycle%SLOTS]);
        write_due[cycle%SLOTS] = 1'b0;
        last_write[address]    = int'(cycle);
        words[address]         = (words[address] & ~bits) | (write_data[cycle%SLOTS] & bits);
        if (bits == bank_bits('1)) known[address] = 1'b1;
      end
    endfunction

    // Compare the output of one cycle
    function void check(input int unsigned cycle, input word_t seen);
      if (data_due[cycle%SLOTS]) begin
        data_due[cycle%SLOTS] = 1'b0;
        held                  = data_word[cycle%SLOTS];
        held_known            = data_known[cycle%SLOTS];
        held_address          = data_address[cycle%SLOTS];
        held_cycle            = data_cycle[cycle%SLOTS];
        reads++;
      end
      if (!held_known) return;
      checks++;
      if (seen !== held) begin
        errors++;
        if (errors <= 5) begin
          $display("tb_ram_tree: MISMATCH %s, cycle %0d, read of word %0d presented in cycle %0d: expected %h, seen %h",
                   shape.label, cycle, held_address, held_cycle, held, seen);
        end
      end
    endfunction
  endclass

  // Planned requests of each phase
  class traffic;
    shape_t      shape;
    int unsigned cluster_words;
    int unsigned hot    [$];
    int unsigned recent [$];
    step_t       pending;
    step_t       steps  [$];
    case_random  generator;

    function new(input shape_t setup, input case_random source);
      shape         = setup;
      generator     = source;
      cluster_words = shape.group_words * shape.cluster_groups;
      pending       = '{default: 0};

      // Collect the first and last words of every group
      for (int group = 0; group < shape.groups; group++) begin
        int unsigned first = group * shape.group_words;
        int unsigned last = word_in_group(group, shape.group_words - 1);
        hot.push_back(first);
        hot.push_back(first + 1);
        hot.push_back(last);
        hot.push_back(generator.range(last, first));
      end
      hot.push_back(shape.depth - 1);
    endfunction

    function int unsigned word_in_group(input int unsigned group, input int unsigned offset);
      int unsigned base = group * shape.group_words;
      int unsigned limit = (base + shape.group_words < shape.depth) ? base + shape.group_words : shape.depth;
      return base + offset % (limit - base);
    endfunction

    function int unsigned word_in_cluster(input int unsigned cluster, input int unsigned offset);
      int unsigned base = cluster * cluster_words;
      int unsigned limit = (base + cluster_words < shape.depth) ? base + cluster_words : shape.depth;
      return base + offset % (limit - base);
    endfunction

    // Any word of another cluster, or of another group where there is one cluster
    function int unsigned other_row(input int unsigned address);
      int unsigned step;
      if (shape.clusters > 1) begin
        step = generator.range(shape.clusters - 1, 1);
        return word_in_cluster((address / cluster_words + step) % shape.clusters, generator.next());
      end
      step = generator.range(shape.groups - 1, 1);
      return word_in_group((address / shape.group_words + step) % shape.groups, generator.next());
    endfunction

    // Another group of the same cluster where the cluster has one
    function int unsigned neighbour_group(input int unsigned address);
      int unsigned group = address / shape.group_words;
      int unsigned first = (address / cluster_words) * shape.cluster_groups;
      int unsigned count = (first + shape.cluster_groups < shape.groups) ? shape.cluster_groups : shape.groups - first;
      if (count < 2) return other_row(address);
      return word_in_group(first + (group - first + generator.range(count - 1, 1)) % count, generator.next());
    endfunction

    // Boundary words half the time, else any word or a recent write
    function int unsigned pick_address();
      case (generator.range(3))
        0, 1: return hot[generator.range(hot.size()-1)];
        2: return generator.range(shape.depth - 1);
        default: return (recent.size() > 0) ? recent[generator.range(recent.size()-1)] : 0;
      endcase
    endfunction

    function int unsigned random_mask();
      return generator.range((1 << shape.banks) - 1, 1);
    endfunction

    function void write_word(input int unsigned address, input int unsigned mask);
      if (address >= shape.depth) $fatal(1, "tb_ram_tree: %s write of word %0d", shape.label, address);
      pending.write         = 1'b1;
      pending.write_address = address;
      pending.mask          = mask;
    endfunction

    function void read_word(input int unsigned address);
      if (address >= shape.depth) $fatal(1, "tb_ram_tree: %s read of word %0d", shape.label, address);
      pending.read         = 1'b1;
      pending.read_address = address;
    endfunction

    // Close the planned cycle
    // A single-port case keeps one of the two requests of a cycle.
    function void next_cycle();
      if (shape.single && pending.write && pending.read) begin
        if (generator.range(1) == 0) pending.read = 1'b0;
        else pending.write = 1'b0;
      end
      if (pending.write) begin
        recent.push_back(pending.write_address);
        if (recent.size() > 8) void'(recent.pop_front());
      end
      steps.push_back(pending);
      pending = '{default: 0};
    endfunction

    function string phase_name(input int unsigned phase);
      case (phase)
        0: return "fill";
        1: return "random traffic";
        2: return "bursts to one word";
        3: return "bursts across clusters and groups";
        4: return "group boundaries";
        5: return "reads after writes";
        6: return "held data";
        default: return "";
      endcase
    endfunction

    function void plan(input int unsigned phase);
      int unsigned all_banks = (1 << shape.banks) - 1;
      case (phase)
        0: begin
          // Fill every word, reading behind the writes of a two-port case
          for (int address = 0; address < shape.depth; address++) begin
            write_word(address, all_banks);
            if (!shape.single) read_word(generator.range(address));
            next_cycle();
          end
        end

        1: begin
          // Read and write every cycle at random words
          for (int step = 0; step < shape.cycles; step++) begin
            if (generator.range(3) != 0) write_word(pick_address(), random_mask());
            if (generator.range(3) != 0) read_word(pick_address());
            next_cycle();
          end
        end

        2: begin
          // Write and read one word in bursts
          // The idle cycles after a burst show a read that is issued again.
          for (int burst = 0; burst < 48; burst++) begin
            int unsigned address = pick_address();
            int unsigned length = generator.range(8, 2);
            for (int step = 0; step < length; step++) begin
              write_word(address, random_mask());
              read_word(address);
              next_cycle();
            end
            repeat (generator.range(2, 1)) next_cycle();
          end
        end

        3: begin
          // Alternate between clusters and between the groups of one cluster
          // Each read is of the word written in the cycle before.
          for (int burst = 0; burst < 48; burst++) begin
            int unsigned offset = generator.next();
            int unsigned previous = word_in_cluster(0, offset);
            for (int step = 0; step < 8; step++) begin
              int unsigned address;
              if (burst % 2 == 0) address = word_in_cluster(step % shape.clusters, offset);
              else address = word_in_group(step % shape.groups, offset);
              write_word(address, random_mask());
              read_word(previous);
              next_cycle();
              previous = address;
            end
          end
        end

        4: begin
          // Cross every group boundary in both directions
          for (int group = 1; group <= shape.groups; group++) begin
            int unsigned upper = (group < shape.groups) ? group * shape.group_words : 0;
            int unsigned lower = (upper > 0) ? upper - 1 : shape.depth - 1;
            write_word(lower, all_banks);
            read_word(upper);
            next_cycle();
            write_word(upper, all_banks);
            read_word(lower);
            next_cycle();
            read_word(upper);
            next_cycle();
            write_word(lower, random_mask());
            read_word(lower);
            next_cycle();
            read_word(upper);
            next_cycle();
            read_word(lower);
            next_cycle();
          end
        end

        5: begin
          // Read the written word or another row one, two and three cycles later
          for (int trial = 0; trial < 96; trial++) begin
            for (int distance = 1; distance <= 3; distance++) begin
              int unsigned address = pick_address();
              int unsigned target;
              case (trial % 3)
                0: target = address;
                1: target = other_row(address);
                default: target = neighbour_group(address);
              endcase
              write_word(address, random_mask());
              if (generator.range(1) == 0) read_word(other_row(address));
              next_cycle();
              for (int gap = 1; gap < distance; gap++) begin
                if (generator.range(1) == 0) read_word(pick_address());
                next_cycle();
              end
              read_word(target);
              if (trial % 3 == 0) write_word(other_row(address), random_mask());
              next_cycle();
              if (trial % 3 != 0) begin
                read_word(address);
                next_cycle();
              end
            end
          end
        end

        6: begin
          // Hold the read data over idle cycles and writes to its own word
          for (int trial = 0; trial < 32; trial++) begin
            int unsigned address = pick_address();
            read_word(address);
            next_cycle();
            repeat (generator.range(shape.read_latency + 3, 1)) begin
              if (generator.range(1) == 0) write_word(address, random_mask());
              next_cycle();
            end
            read_word(address);
            next_cycle();
          end
          repeat (shape.read_latency + 2) next_cycle();
        end

        default: begin
        end
      endcase
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
