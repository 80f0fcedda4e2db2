// Transaction-level reference model

package gr_fib_model_pkg;

  import gr_fib_tb_pkg::*;

  typedef logic [146:0] route_key_t;

  typedef enum int {
    ENGINE_NONE,
    ENGINE_ROUTE,
    ENGINE_HOP,
    ENGINE_BARRIER,
    ENGINE_RULE,
    ENGINE_COUNTER
  } engine_e;

  typedef enum int {
    EFFECT_NONE,
    EFFECT_ROUTE,
    EFFECT_HOP,
    EFFECT_GROUP,
    EFFECT_ACL
  } effect_e;

  typedef enum int {
    RULE_LIVE,
    RULE_STAGED_INSERT,
    RULE_STAGED_DELETE
  } rule_state_e;

  // Winning rule of one ACL view, or none
  typedef struct packed {
    bit          hit;
    logic [15:0] id;
    logic [15:0] rank;
    logic [1:0]  action;
    target_t     target;
    logic [2:0]  traffic_class;
  } acl_outcome_t;

  typedef struct {
    bit        present;
    acl_rule_t rule;
  } acl_override_t;

  typedef logic [311:0] hashed_key_t;

  typedef struct {
    key_data_t   key;
    longint      cycle;
    logic [31:0] seed;
    logic [4:0]  rotate;
    bit          other_valid;
    logic [31:0] other_seed;
    logic [4:0]  other_rotate;
  } key_entry_t;

  typedef struct {
    route_key_t route;
    bit         present;
    target_t    target;
  } route_override_t;

  typedef struct packed {
    bit          found;
    target_t     target;
    int unsigned length;
  } match_t;

  function automatic route_key_t make_route_key(input logic [9:0] vrf, input logic family,
                                                input int unsigned length,
                                                input logic [127:0] prefix);
    return {vrf, family, length[7:0], mask_prefix(prefix, family, length)};
  endfunction

  class command_record;
    int unsigned serial;
    logic [15:0] tag;
    logic [7:0] opcode;
    engine_e engine;
    logic [7:0] code;
    bit no_change;
    longint issue_cycle;
    longint done_cycle;
    bit completed;
    bit pool_full_seen;
    beat_t beats[$];

    effect_e effect;
    route_key_t route;
    bit old_present;
    target_t old_target;
    bit new_present;
    target_t new_target;
    logic [15:0] hop;
    bit old_known;
    logic [63:0] old_data;
    logic [11:0] group;
    int unsigned old_count;
    logic [15:0] old_buckets[BUCKET_COUNT];

    // ACL commands
    acl_rule_t rule;
    bit has_alternative;
    logic [7:0] alternative_code;
    bit maybe_table_full;
    acl_rule_t acl_added[$];
    acl_rule_t acl_removed[$];
    logic [15:0] counter_id;
    longint low_packets;
    longint low_bytes;

    function new();
      effect = EFFECT_NONE;
      completed = 0;
      done_cycle = -1;
      pool_full_seen = 0;
      has_alternative = 0;
      maybe_table_full = 0;
    endfunction
  endclass

  class gr_fib_model;

    // Route state
    target_t routes[route_key_t];
    int unsigned length_count[2*VRF_COUNT][129];

    // Next-hop and ECMP state
    logic [63:0] hop_data[NEXT_HOP_COUNT];
    bit hop_known[NEXT_HOP_COUNT];
    logic [15:0] buckets[GROUP_COUNT][BUCKET_COUNT];
    int unsigned member_count[GROUP_COUNT];

    // Registers
    logic [31:0] hash_seed;
    logic [4:0] hash_rotate;

    // Hash register write taken by the port but not yet answered
    bit hash_open;
    logic [31:0] open_seed;
    logic [4:0] open_rotate;
    logic [31:0] err_log;
    logic [31:0] err_count;
    logic [1:0] irq_status;
    logic [1:0] irq_enable;
    logic [31:0] lookups[2];
    logic [31:0] completions_sent;

    // ACL state
    bit acl_en;
    acl_tuple_t tuples[ACL_TABLES];
    acl_rule_t acl_rules[int];
    rule_state_e acl_state[int];
    acl_rule_t visible[logic [10:0]][int];
    int staged_ids[$];
    int unsigned staged_count;
    bit generation;
    int unsigned table_rules[ACL_TABLES];
    int unsigned table_dead_slots[ACL_TABLES];
    int unsigned key_rules[hashed_key_t];

    // Counters per rule identifier
    longint left_packets[int];
    longint left_bytes[int];
    longint read_packets[int];
    longint read_bytes[int];
    longint count_cycle;
    longint cycle_packets[int];
    longint cycle_bytes[int];

    // Traffic in flight
    key_entry_t lane_queue[2][$];
    beat_t pending_beats[$];
    command_record outstanding[$];
    command_record history[$];
    int unsigned serial;

    bit trace;

    // Capacity errors are legal only where a test expects them
    bit allow_capacity_errors;

    // Statistics
    int unsigned passed;
    int unsigned failed;
    int unsigned error_print_limit;
    longint results_checked[2];
    longint ambiguous_results;
    longint old_answers;
    longint new_answers;
    int unsigned codes_seen[int unsigned];
    int unsigned no_change_seen[int unsigned];
    result_data_t last_result[2];
    logic [7:0] code_of_tag[logic [15:0]];
    bit no_change_of_tag[logic [15:0]];
    logic [79:0] data_of_tag[logic [15:0]];
    longint acl_hits_seen;
    longint other_hash_answers;
    longint acl_ambiguous;
    longint acl_old_answers;
    longint acl_new_answers;
    int unsigned table_full_optional;

    function new();
      error_print_limit = 40;
      other_hash_answers = 0;
      passed = 0;
      failed = 0;
      allow_capacity_errors = 0;
      acl_en = 0;
      serial = 0;
      for (int g = 0; g < GROUP_COUNT; g++)
        for (int b = 0; b < BUCKET_COUNT; b++) buckets[g][b] = '0;
      reset();
    endfunction

    // Check bookkeeping
    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        if (failed <= error_print_limit) $display("[%0t] FAIL %s", $time, what);
        else if (failed == error_print_limit + 1)
          $display("[%0t] FAIL further failures not printed", $time);
      end
    endfunction

    // Return to the state after initialization
    function void reset();
      routes.delete();
      for (int v = 0; v < 2 * VRF_COUNT; v++) for (int l = 0; l <= 128; l++) length_count[v][l] = 0;
      for (int h = 0; h < NEXT_HOP_COUNT; h++) hop_known[h] = 0;
      for (int g = 0; g < GROUP_COUNT; g++) member_count[g] = 0;
      hash_seed = '0;
      hash_rotate = '0;
      hash_open = 0;
      err_log = '0;
      err_count = '0;
      irq_status = '0;
      irq_enable = '0;
      lookups[0] = '0;
      lookups[1] = '0;
      completions_sent = '0;
      lane_queue[0].delete();
      lane_queue[1].delete();
      pending_beats.delete();
      outstanding.delete();
      history.delete();
      acl_reset();
    endfunction

    function void acl_reset();
      for (int t = 0; t < ACL_TABLES; t++) begin
        tuples[t] = '0;
        table_rules[t] = 0;
        table_dead_slots[t] = 0;
      end
      acl_rules.delete();
      acl_state.delete();
      visible.delete();
      staged_ids.delete();
      staged_count = 0;
      generation = 0;
      key_rules.delete();
      left_packets.delete();
      left_bytes.delete();
      read_packets.delete();
      read_bytes.delete();
      cycle_packets.delete();
      cycle_bytes.delete();
      count_cycle = -1;
    endfunction

    // Route table primitives
    function automatic int unsigned family_slot(logic [9:0] vrf, logic family);
      return 32'({vrf, family});
    endfunction

    function void route_set(route_key_t route, bit present, target_t target);
      int unsigned slot;
      int unsigned length;
      slot   = 32'(route[146:136]);
      length = 32'(route[135:128]);
      if (routes.exists(route)) begin
        if (!present) begin
          routes.delete(route);
          length_count[slot][length]--;
        end else routes[route] = target;
      end else if (present) begin
        routes[route] = target;
        length_count[slot][length]++;
      end
    endfunction

    function bit route_get(route_key_t route, output target_t target);
      if (routes.exists(route)) begin
        target = routes[route];
        return 1;
      end
      target = '0;
      return 0;
    endfunction

    // Longest match over the table with overrides, lengths up to limit
    function match_t longest_match(logic [9:0] vrf, logic family, logic [127:0] address,
                                   int unsigned limit, ref route_override_t overrides[$]);
      match_t match;
      int unsigned slot;
      int unsigned top;
      route_key_t route;
      bit hit;
      bit overridden;
      target_t target;
      match = '{found: 0, target: '0, length: 0};
      slot  = family_slot(vrf, family);
      top   = max_length(family);
      if (limit < top) top = limit;
      for (int length = top; length >= 0; length--) begin
        bit probe;
        probe = length_count[slot][length] != 0;
        foreach (overrides[i])
        if (overrides[i].route[146:128] == {vrf, family, 8'(length)}) probe = 1;
        if (!probe) continue;
        route = make_route_key(vrf, family, length, address);
        overridden = 0;
        hit = 0;
        // The earliest change of a route holds its oldest value
        foreach (overrides[i]) begin
          if (!overridden && overrides[i].route == route) begin
            overridden = 1;
            hit = overrides[i].present;
            target = overrides[i].target;
          end
        end
        if (!overridden) hit = route_get(route, target);
        if (hit) begin
          match.found  = 1;
          match.target = target;
          match.length = length;
          return match;
        end
      end
      return match;
    endfunction

    // Result of a match in the newest state, used by the stand-in
    function result_data_t lookup_now(key_data_t key, logic [31:0] seed, logic [4:0] rotate);
      route_override_t none[$];
      command_record no_commits[$];
      key_fields_t fields;
      match_t match;
      acl_outcome_t acl;
      result_fields_t result;
      bit redirect_only;
      fields = key_fields(key);
      match = longest_match(fields.vrf, fields.family, fields.destination, 128, none);
      acl = acl_search(key, no_commits, 0);
      result = '0;
      result.traffic_class = fields.priority_code;
      redirect_only = 0;
      if (acl.hit) begin
        result.acl_hit = 1;
        result.rule = acl.id;
        if (acl.action == ACTION_REMARK) result.traffic_class = acl.traffic_class;
        if (acl.action == ACTION_DENY) begin
          result.status = STATUS_DENY;
          return result;
        end
        if (acl.action == ACTION_REDIRECT) begin
          redirect_only = !match.found;
          match.found = 1;
          if (redirect_only) match.length = 0;
          match.target = acl.target;
        end
      end
      if (!match.found) return result;
      if (match.target.ecmp) begin
        logic [11:0] group;
        logic [15:0] hop;
        group = match.target.index[11:0];
        if (member_count[group] == 0) return result;
        hop = buckets[group][flow_bucket(key, seed, rotate)];
        result.ecmp = 1;
        result.group = group;
        result.next_hop = hop;
      end else result.next_hop = match.target.index;
      result.status = STATUS_HIT;
      result.default_route = match.length == 0 && !redirect_only;
      result.length = 8'(match.length);
      result.data = hop_known[result.next_hop] ? hop_data[result.next_hop] : '0;
      return result;
    endfunction

    // Key admitted at a port
    function void key_accepted(int lane, key_data_t key, longint cycle);
      key_entry_t entry;
      entry.key = key;
      entry.cycle = cycle;
      entry.seed = hash_seed;
      entry.rotate = hash_rotate;
      entry.other_valid = hash_open;
      entry.other_seed = open_seed;
      entry.other_rotate = open_rotate;
      lane_queue[lane].push_back(entry);
      lookups[lane]++;
    endfunction

    function bit record_uncertain(command_record record, longint admitted);
      return !record.completed || record.done_cycle > admitted;
    endfunction

    // Next-hop data that a lookup admitted at a cycle may return. A write
    // issued after the deadline is too late for a lookup that saw an old route.
    function bit data_acceptable(logic [15:0] hop, logic [63:0] data, longint admitted,
                                 longint deadline);
      bit first;
      first = 1;
      foreach (history[i]) begin
        if (history[i].effect == EFFECT_HOP && history[i].hop == hop && record_uncertain(
                history[i], admitted
            )) begin
          if (first && (!history[i].old_known || history[i].old_data == data)) return 1;
          first = 0;
          if (history[i].issue_cycle <= deadline && history[i].beats[1][63:0] == data) return 1;
        end
      end
      if (first) return !hop_known[hop] || hop_data[hop] == data;
      return 0;
    endfunction

    // Compare one result against a candidate route match
    function bit result_matches(key_entry_t entry, match_t match, result_fields_t seen,
                                longint deadline, acl_outcome_t acl);
      key_fields_t fields;
      result_fields_t expected;
      bit redirect_only;
      fields = key_fields(entry.key);
      expected = '0;
      expected.traffic_class = fields.priority_code;
      redirect_only = 0;

      // Apply the winning rule
      if (acl.hit) begin
        expected.acl_hit = 1;
        expected.rule = acl.id;
        if (acl.action == ACTION_REMARK) expected.traffic_class = acl.traffic_class;
        if (acl.action == ACTION_DENY) begin
          expected.status = STATUS_DENY;
          return seen == expected;
        end
        if (acl.action == ACTION_REDIRECT) begin
          if (!match.found) begin
            match.found = 1;
            match.length = 0;
            redirect_only = 1;
          end
          match.target = acl.target;
        end
      end

      if (!match.found) return seen == expected;
      expected.status = STATUS_HIT;
      expected.default_route = match.length == 0 && !redirect_only;
      expected.length = 8'(match.length);
      if (!match.target.ecmp) begin
        expected.next_hop = match.target.index;
        expected.data = seen.data;
        return seen == expected && data_acceptable(
            expected.next_hop, seen.data, entry.cycle, deadline
        );
      end else begin
        logic [11:0] group;
        logic [6:0] bucket;
        bit empty_possible;
        bit hop_possible;
        result_fields_t miss;
        group = match.target.index[11:0];
        bucket = flow_bucket(entry.key, entry.seed, entry.rotate);
        empty_possible = 0;
        hop_possible = 0;

        // Walk the group states from the oldest uncertain one to the newest in time
        begin
          bit first;
          bit usable;
          first  = 1;
          usable = 1;
          foreach (history[i]) begin
            if (history[i].effect == EFFECT_GROUP && history[i].group == group && record_uncertain(
                    history[i], entry.cycle
                )) begin
              if (first || usable) begin
                if (history[i].old_count == 0) empty_possible = 1;
                if (history[i].old_buckets[bucket] == seen.next_hop) hop_possible = 1;
              end
              first  = 0;
              usable = history[i].issue_cycle <= deadline;
            end
          end
          if (usable) begin
            if (member_count[group] == 0) empty_possible = 1;
            if (buckets[group][bucket] == seen.next_hop) hop_possible = 1;
          end
        end
        miss = expected;
        miss.status = STATUS_MISS;
        miss.default_route = 0;
        miss.length = 0;
        if (empty_possible && seen == miss) return 1;
        expected.ecmp = 1;
        expected.group = group;
        expected.next_hop = seen.next_hop;
        expected.data = seen.data;
        return hop_possible && seen == expected && data_acceptable(
            seen.next_hop, seen.data, entry.cycle, deadline
        );
      end
    endfunction

    // Result leaving a port
    function void result_seen(int lane, result_data_t data, longint cycle);
      key_entry_t entry;
      key_fields_t fields;
      result_fields_t seen;
      command_record uncertain[$];
      command_record commits[$];
      route_override_t overrides[$];
      match_t candidates[$];
      longint deadlines[$];
      acl_outcome_t views[$];
      longint view_deadlines[$];
      match_t match;
      bit ok;
      if (lane_queue[lane].size() == 0) begin
        check(0, $sformatf("lane %0d result without a key: %s", lane, result_text(data)));
        return;
      end
      entry  = lane_queue[lane].pop_front();
      fields = key_fields(entry.key);
      seen   = data;
      last_result[lane] = data;
      results_checked[lane]++;

      // Collect route changes and commits that the lookup may or may not see
      foreach (history[i]) begin
        if (history[i].effect == EFFECT_ROUTE && history[i].route[146:136] ==
            {fields.vrf, fields.family} && record_uncertain(
                history[i], entry.cycle
            ))
          uncertain.push_back(history[i]);
        if (history[i].effect == EFFECT_ACL && record_uncertain(history[i], entry.cycle))
          commits.push_back(history[i]);
      end

      // Evaluate the newest state and every older prefix of the changes
      for (int k = uncertain.size(); k >= 0; k--) begin
        longint deadline;
        deadline = 64'h7FFF_FFFF_FFFF_FFFF;
        for (int j = k; j < uncertain.size(); j++)
        if (uncertain[j].completed && uncertain[j].done_cycle < deadline)
          deadline = uncertain[j].done_cycle;
        deadlines.push_back(deadline);
        overrides.delete();
        for (int j = uncertain.size() - 1; j >= k; j--) begin
          route_override_t entry_override;
          entry_override.route   = uncertain[j].route;
          entry_override.present = uncertain[j].old_present;
          entry_override.target  = uncertain[j].old_target;
          overrides.push_front(entry_override);
        end
        match = longest_match(fields.vrf, fields.family, fields.destination, 128, overrides);
        candidates.push_back(match);
      end
      if (uncertain.size() != 0) ambiguous_results++;

      // The ACL view after every commit, then before each of the newest ones
      for (int k = commits.size(); k >= 0; k--) begin
        longint deadline;
        deadline = 64'h7FFF_FFFF_FFFF_FFFF;
        for (int j = k; j < commits.size(); j++)
        if (commits[j].completed && commits[j].done_cycle < deadline)
          deadline = commits[j].done_cycle;
        view_deadlines.push_back(deadline);
        views.push_back(acl_search(entry.key, commits, k));
      end
      if (commits.size() != 0) acl_ambiguous++;

      ok = 0;
      // Try the hash registers before and after a write in flight
      for (int state = 0; state < (entry.other_valid ? 2 : 1); state++) begin
        key_entry_t tried;
        tried = entry;
        if (state == 1) begin
          tried.seed   = entry.other_seed;
          tried.rotate = entry.other_rotate;
        end
        foreach (views[v]) begin
          foreach (candidates[i]) begin
            if (!ok && result_matches(
                    tried,
                    candidates[i],
                    data,
                    deadlines[i] < view_deadlines[v] ? deadlines[i] : view_deadlines[v],
                    views[v]
                )) begin
              ok = 1;
              if (uncertain.size() != 0 && candidates[i] != candidates[0]) old_answers++;
              else if (uncertain.size() != 0 && candidates[candidates.size()-1] != candidates[0])
                new_answers++;
              if (commits.size() != 0 && views[v] != views[0]) acl_old_answers++;
              else if (commits.size() != 0 && views[views.size()-1] != views[0]) acl_new_answers++;
              if (state == 1) other_hash_answers++;
            end
          end
        end
      end
      if (!ok) begin
        string expected_text;
        expected_text = "";
        foreach (candidates[i]) begin
          expected_text = {
            expected_text,
            candidates[i].found ? $sformatf(
                " [%s /%0d]", target_text(candidates[i].target), candidates[i].length
            ) : " [miss]"
          };
        end
        foreach (views[v]) begin
          expected_text = {
            expected_text,
            views[v].hit ? $sformatf(
                " [rule %0d action %0d %s tc %0d]",
                views[v].id,
                views[v].action,
                target_text(
                    views[v].target
                ),
                views[v].traffic_class
            ) : " [no rule]"
          };
        end
        check(0, $sformatf(
              "lane %0d key %s admitted %0d: expected%s, seen %s",
              lane,
              key_text(
                  entry.key
              ),
              entry.cycle,
              expected_text,
              result_text(
                  data
              )
              ));
      end else check(1, "");

      // Count the hit against the rule that the design chose, or the newest view
      if (ok && seen.acl_hit) count_hit(seen.rule, fields.packet_length, cycle);
      else if (!ok && views[0].hit) count_hit(views[0].id, fields.packet_length, cycle);
      if (seen.acl_hit) acl_hits_seen++;
      prune();
    endfunction

    function void count_hit(logic [15:0] id, logic [15:0] bytes, longint cycle);
      int index;
      index = 32'(id);
      if (cycle != count_cycle) begin
        cycle_packets.delete();
        cycle_bytes.delete();
        count_cycle = cycle;
      end
      left_packets[index] = (left_packets.exists(index) ? left_packets[index] : 0) + 1;
      left_bytes[index] = (left_bytes.exists(index) ? left_bytes[index] : 0) + longint'(bytes);
      cycle_packets[index] = (cycle_packets.exists(index) ? cycle_packets[index] : 0) + 1;
      cycle_bytes[index] = (cycle_bytes.exists(index) ? cycle_bytes[index] : 0) + longint'(bytes);
    endfunction

    // Winner among the visible rules, with the newest commits from first on undone
    function acl_outcome_t acl_search(key_data_t key, ref command_record commits[$], input int first);
      acl_override_t undone[int];
      acl_outcome_t best;
      key_fields_t fields;
      logic [10:0] slot;
      fields = key_fields(key);
      slot = {fields.vrf, fields.family};
      best = '0;
      for (int j = commits.size() - 1; j >= first; j--) begin
        foreach (commits[j].acl_added[i]) undone[32'(commits[j].acl_added[i].id)] = '{0, commits[j].acl_added[i]};
        foreach (commits[j].acl_removed[i])
          undone[32'(commits[j].acl_removed[i].id)] = '{1, commits[j].acl_removed[i]};
      end
      if (visible.exists(slot)) begin
        foreach (visible[slot][id]) begin
          if (!undone.exists(id)) acl_consider(best, visible[slot][id], key);
        end
      end
      foreach (undone[id]) if (undone[id].present) acl_consider(best, undone[id].rule, key);
      return best;
    endfunction

    function void acl_consider(inout acl_outcome_t best, input acl_rule_t rule, input key_data_t key);
      if (!acl_rule_matches(rule, key)) return;
      if (best.hit && (rule.rank < best.rank || (rule.rank == best.rank && rule.id > best.id)))
        return;
      best.hit = 1;
      best.id = rule.id;
      best.rank = rule.rank;
      best.action = rule.action;
      best.target = rule.target;
      best.traffic_class = rule.traffic_class;
    endfunction

    // Drop history that no lookup in flight can still see
    function void prune();
      longint oldest;
      oldest = -1;
      for (int lane = 0; lane < 2; lane++)
      if (lane_queue[lane].size() != 0) begin
        if (oldest < 0 || lane_queue[lane][0].cycle < oldest) oldest = lane_queue[lane][0].cycle;
      end
      while (history.size() != 0 && history[0].completed &&
             (oldest < 0 || history[0].done_cycle <= oldest))
      void'(history.pop_front());
    endfunction

    // Command beat admitted at the port
    function command_record command_beat(beat_t beat, bit last, longint cycle);
      command_record record;
      pending_beats.push_back(beat);
      if (!last) return null;
      record = new();
      record.beats = pending_beats;
      pending_beats.delete();
      record.serial = serial++;
      record.issue_cycle = cycle;
      decode(record);
      if (trace)
        $display(
            "[%0t] trace: command tag %0h opcode %02h at cycle %0d: %s",
            $time,
            record.tag,
            record.opcode,
            cycle,
            record_text(
                record
            )
        );
      outstanding.push_back(record);
      if (record.effect != EFFECT_NONE) history.push_back(record);
      return record;
    endfunction

    function string record_text(command_record record);
      if (record.effect == EFFECT_ROUTE)
        return $sformatf(
            "%s %s -> %s, code %0d no-change %0d",
            record.opcode == OP_ROUTE_ADD ? "add" : "delete",
            prefix_text(
                record.route[146:137],
                record.route[136],
                record.route[127:0],
                32'(record.route[135:128])
            ),
            record.new_present ? target_text(
                record.new_target
            ) : "none",
            record.code,
            record.no_change
        );
      return $sformatf("code %0d no-change %0d", record.code, record.no_change);
    endfunction

    function int expected_beats(logic [7:0] opcode);
      case (opcode)
        OP_ROUTE_ADD, OP_ROUTE_DELETE, OP_NEXT_HOP_WRITE: return 2;
        OP_BUCKET_WRITE, OP_MEMBER_ADD, OP_MEMBER_REMOVE, OP_MEMBER_REPLACE, OP_BARRIER: return 1;
        OP_ACL_INSERT: return acl_en ? 4 : 0;
        OP_ACL_DELETE, OP_ACL_COMMIT, OP_ACL_DISCARD, OP_ACL_TUPLE, OP_COUNTER_READ:
        return acl_en ? 1 : 0;
        default: return -1;
      endcase
    endfunction

    // Predict the outcome and apply the effect of one command
    function void decode(command_record record);
      beat_t head;
      int beats;
      head = record.beats[0];
      record.opcode = head[7:0];
      record.tag = head[23:8];
      record.code = CODE_NONE;
      record.no_change = 0;
      record.engine = ENGINE_NONE;
      beats = expected_beats(record.opcode);
      if (beats < 0) begin
        record.code = CODE_BAD_OPCODE;
        return;
      end
      if (beats == 0) begin
        record.code = CODE_UNSUPPORTED;
        return;
      end
      if (beats != record.beats.size()) begin
        record.code = CODE_BAD_FRAME;
        return;
      end
      case (record.opcode)
        OP_ROUTE_ADD, OP_ROUTE_DELETE: begin
          record.engine = ENGINE_ROUTE;
          apply_route(record);
        end
        OP_BARRIER: record.engine = ENGINE_BARRIER;
        OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_COMMIT, OP_ACL_DISCARD, OP_ACL_TUPLE: begin
          record.engine = ENGINE_RULE;
          apply_rule(record);
        end
        OP_COUNTER_READ: begin
          record.engine = ENGINE_COUNTER;
          counter_request(record);
        end
        default: begin
          record.engine = ENGINE_HOP;
          apply_hop(record);
        end
      endcase
    endfunction

    function void apply_route(command_record record);
      beat_t head;
      logic [9:0] vrf;
      logic family;
      int unsigned length;
      target_t target;
      int unsigned covering_length;
      target_t present_target;
      head = record.beats[0];
      vrf = head[41:32];
      family = head[42];
      length = 32'(head[50:43]);
      target.ecmp = head[51];
      target.index = head[67:52];
      covering_length = 32'(head[75:68]);

      // Field checks
      if (length > max_length(family)) record.code = CODE_BAD_FIELD;
      if (record.opcode == OP_ROUTE_ADD && target.ecmp && 32'(target.index) >= GROUP_COUNT)
        record.code = CODE_BAD_FIELD;
      if (record.opcode == OP_ROUTE_DELETE && length > 0 && covering_length >= length)
        record.code = CODE_BAD_FIELD;
      if (record.opcode == OP_ROUTE_DELETE && length > 0 && covering_length > 0 && target.ecmp &&
          32'(target.index) >= GROUP_COUNT)
        record.code = CODE_BAD_FIELD;
      if (record.code != CODE_NONE) return;

      record.effect = EFFECT_ROUTE;
      record.route = make_route_key(vrf, family, length, record.beats[1]);
      record.old_present = route_get(record.route, present_target);
      record.old_target = present_target;
      if (record.opcode == OP_ROUTE_ADD) begin
        record.new_present = 1;
        record.new_target  = target;
      end else begin
        record.new_present = 0;
        record.new_target  = '0;
        record.no_change   = !record.old_present || hidden(record.route);
        if (!record.no_change && length > 0) check_covering(record, target, covering_length);
      end
      route_set(record.route, record.new_present, record.new_target);
    endfunction

    // Stimulus check: a delete must name its true covering route
    function void check_covering(command_record record, target_t target,
                                 int unsigned covering_length);
      route_override_t none[$];
      match_t covering;
      int unsigned length;
      length = 32'(record.route[135:128]);
      covering = longest_match(record.route[146:137], record.route[136], record.route[127:0],
                               length - 1, none);
      if (!covering.found)
        check(covering_length == 0, "stimulus: delete names a covering that is absent");
      else
        check(
            covering.length == covering_length &&
              (covering.target == target || covering_length == 0),
            $sformatf(
            "stimulus: delete covering %s /%0d, model has %s /%0d",
            target_text(
                target
            ),
            covering_length,
            target_text(
                covering.target
            ),
            covering.length
            ));
    endfunction

    // Key that selects the buckets of a rule in its table
    function hashed_key_t hashed_key(acl_rule_t rule);
      acl_tuple_t tuple;
      logic [127:0] source;
      logic [127:0] destination;
      tuple = tuples[rule.table_index];
      source = rule.source;
      destination = rule.destination;
      if (rule.family == FAMILY_IPV4) begin
        source[127:32] = '0;
        destination[127:32] = '0;
      end
      return {
        rule.table_index,
        rule.vrf,
        rule.family,
        mask_prefix(source, rule.family, 32'(tuple.source_length)),
        mask_prefix(destination, rule.family, 32'(tuple.destination_length)),
        tuple.protocol_exact ? rule.protocol : 8'd0,
        tuple.source_port_exact ? rule.source_port_low : 16'd0,
        tuple.destination_port_exact ? rule.destination_port_low : 16'd0
      };
    endfunction

    function bit rule_fits(acl_rule_t rule);
      acl_tuple_t tuple;
      tuple = tuples[rule.table_index];
      if (32'(rule.source_length) > max_length(rule.family)) return 0;
      if (32'(rule.destination_length) > max_length(rule.family)) return 0;
      if (rule.source_port_low > rule.source_port_high) return 0;
      if (rule.destination_port_low > rule.destination_port_high) return 0;
      if (rule.action == ACTION_REDIRECT && rule.target.ecmp && 32'(rule.target.index) >= GROUP_COUNT)
        return 0;
      if (32'(rule.id) >= ACL_RULE_IDS) return 0;
      if (rule.family != tuple.family) return 0;
      if (rule.source_length < tuple.source_length) return 0;
      if (rule.destination_length < tuple.destination_length) return 0;
      if (tuple.protocol_exact && rule.protocol_any) return 0;
      if (tuple.source_port_exact && rule.source_port_low != rule.source_port_high) return 0;
      if (tuple.destination_port_exact && rule.destination_port_low != rule.destination_port_high)
        return 0;
      return 1;
    endfunction

    function void set_alternative(command_record record, logic [7:0] code);
      record.has_alternative = 1;
      record.alternative_code = code;
    endfunction

    function void stage_id(int id, rule_state_e state);
      acl_state[id] = state;
      staged_ids.push_back(id);
      staged_count++;
    endfunction

    function void rule_enter(acl_rule_t rule);
      hashed_key_t key;
      key = hashed_key(rule);
      acl_rules[32'(rule.id)] = rule;
      table_rules[rule.table_index]++;
      key_rules[key] = (key_rules.exists(key) ? key_rules[key] : 0) + 1;
    endfunction

    function void rule_leave(int id);
      hashed_key_t key;
      acl_rule_t rule;
      rule = acl_rules[id];
      key = hashed_key(rule);
      table_rules[rule.table_index]--;
      if (key_rules[key] <= 1) key_rules.delete(key);
      else key_rules[key]--;
      acl_rules.delete(id);
      acl_state.delete(id);
    endfunction

    // Rule engine commands
    function void apply_rule(command_record record);
      beat_t head;
      int id;
      head = record.beats[0];
      id = 32'(head[55:40]);
      case (record.opcode)
        OP_ACL_INSERT: begin
          hashed_key_t key;
          record.rule = acl_rule_of(record.beats);
          if (!rule_fits(record.rule)) record.code = CODE_BAD_FIELD;
          else if (acl_rules.exists(id)) record.code = CODE_RULE_EXISTS;
          else if (staged_count >= ACL_STAGE_LIMIT) record.code = CODE_STAGE_FULL;
          else begin
            key = hashed_key(record.rule);

            // Only a full key is certain to refuse, and only 24 occupied slots can
            if (key_rules.exists(key) && key_rules[key] >= ACL_BUCKET_SLOTS + ACL_STASH)
              record.code = CODE_TABLE_FULL;
            else begin
              record.maybe_table_full = table_rules[record.rule.table_index] +
                  table_dead_slots[record.rule.table_index] >= ACL_BUCKET_SLOTS + ACL_STASH;
              rule_enter(record.rule);
              stage_id(id, RULE_STAGED_INSERT);
            end
          end
        end
        OP_ACL_DELETE: begin
          if (id >= ACL_RULE_IDS) record.code = CODE_BAD_FIELD;
          else if (!acl_rules.exists(id) || acl_state[id] == RULE_STAGED_DELETE)
            record.code = CODE_NOT_FOUND;
          else if (staged_count >= ACL_STAGE_LIMIT) record.code = CODE_STAGE_FULL;
          else if (acl_state[id] == RULE_STAGED_INSERT) begin
            table_dead_slots[acl_rules[id].table_index]++;
            rule_leave(id);
            staged_count++;
          end else stage_id(id, RULE_STAGED_DELETE);
        end
        OP_ACL_COMMIT: begin
          if (staged_count == 0) record.no_change = 1;
          else acl_commit(record);
        end
        OP_ACL_DISCARD: begin
          if (staged_count == 0) record.no_change = 1;
          else acl_discard();
        end
        OP_ACL_TUPLE: begin
          acl_tuple_t tuple;
          logic [4:0] table_index;
          table_index = head[36:32];
          tuple = head[59:40];
          if (32'(tuple.source_length) > max_length(tuple.family) ||
              32'(tuple.destination_length) > max_length(tuple.family))
            record.code = CODE_BAD_FIELD;
          else if (table_rules[table_index] != 0) record.code = CODE_TABLE_BUSY;
          else tuples[table_index] = tuple;
        end
        default: ;
      endcase
    endfunction

    function void acl_commit(command_record record);
      record.effect = EFFECT_ACL;
      foreach (staged_ids[i]) begin
        int id;
        id = staged_ids[i];
        if (!acl_state.exists(id)) continue;
        if (acl_state[id] == RULE_STAGED_INSERT) begin
          acl_rule_t rule;
          rule = acl_rules[id];
          acl_state[id] = RULE_LIVE;
          visible[{rule.vrf, rule.family}][id] = rule;
          record.acl_added.push_back(rule);
        end else if (acl_state[id] == RULE_STAGED_DELETE) begin
          acl_rule_t rule;
          rule = acl_rules[id];
          visible[{rule.vrf, rule.family}].delete(id);
          record.acl_removed.push_back(rule);
          rule_leave(id);
        end
      end
      acl_unstage();
      generation = !generation;
    endfunction

    function void acl_discard();
      foreach (staged_ids[i]) begin
        int id;
        id = staged_ids[i];
        if (!acl_state.exists(id)) continue;
        if (acl_state[id] == RULE_STAGED_INSERT) rule_leave(id);
        else if (acl_state[id] == RULE_STAGED_DELETE) acl_state[id] = RULE_LIVE;
      end
      acl_unstage();
    endfunction

    function void acl_unstage();
      staged_ids.delete();
      staged_count = 0;
      for (int t = 0; t < ACL_TABLES; t++) table_dead_slots[t] = 0;
    endfunction

    // An insert that the design refused for lack of room leaves the stage
    function void withdraw_insert(command_record record);
      int id;
      id = 32'(record.rule.id);
      if (acl_state.exists(id) && acl_state[id] == RULE_STAGED_INSERT) begin
        rule_leave(id);
        foreach (staged_ids[i])
        if (staged_ids[i] == id) begin
          staged_ids.delete(i);
          break;
        end
        staged_count--;
      end
    endfunction

    // Counter read: increments that left before the read are certain
    function void counter_request(command_record record);
      int id;
      id = 32'(record.beats[0][55:40]);
      record.counter_id = 16'(id);
      if (id >= ACL_RULE_IDS) begin
        record.code = CODE_BAD_FIELD;
        return;
      end
      record.low_packets = left_packets.exists(id) ? left_packets[id] : 0;
      record.low_bytes = left_bytes.exists(id) ? left_bytes[id] : 0;
      if (count_cycle == record.issue_cycle && cycle_packets.exists(id)) begin
        record.low_packets -= cycle_packets[id];
        record.low_bytes -= cycle_bytes[id];
      end
    endfunction

    // Counter data seen against the certain and the possible increments
    function bit counter_data_ok(command_record record, logic [127:0] data, output string text);
      int id;
      longint packets;
      longint bytes;
      longint high_packets;
      longint high_bytes;
      longint done_packets;
      longint done_bytes;
      id = 32'(record.counter_id);
      packets = longint'(data[79:48]);
      bytes = longint'(data[127:80]);
      done_packets = read_packets.exists(id) ? read_packets[id] : 0;
      done_bytes = read_bytes.exists(id) ? read_bytes[id] : 0;
      high_packets = left_packets.exists(id) ? left_packets[id] : 0;
      high_bytes = left_bytes.exists(id) ? left_bytes[id] : 0;
      for (int lane = 0; lane < 2; lane++) begin
        foreach (lane_queue[lane][i]) begin
          high_packets++;
          high_bytes += longint'(key_fields(lane_queue[lane][i].key).packet_length);
        end
      end
      text = $sformatf(
          "rule %0d: packets %0d to %0d, bytes %0d to %0d, seen %0d and %0d",
          id,
          record.low_packets - done_packets,
          high_packets - done_packets,
          record.low_bytes - done_bytes,
          high_bytes - done_bytes,
          packets,
          bytes
      );
      read_packets[id] = done_packets + packets;
      read_bytes[id] = done_bytes + bytes;
      return packets >= record.low_packets - done_packets && packets <= high_packets - done_packets &&
          bytes >= record.low_bytes - done_bytes && bytes <= high_bytes - done_bytes;
    endfunction

    // Counts not yet read, certain once no lookup is in flight
    function longint unread_packets(int id);
      return (left_packets.exists(id) ? left_packets[id] : 0) -
          (read_packets.exists(id) ? read_packets[id] : 0);
    endfunction

    function int unsigned visible_count();
      int unsigned count;
      count = 0;
      foreach (visible[slot]) count += visible[slot].num();
      return count;
    endfunction

    function void save_group(command_record record, logic [11:0] group);
      record.effect = EFFECT_GROUP;
      record.group = group;
      record.old_count = member_count[group];
      for (int b = 0; b < BUCKET_COUNT; b++) record.old_buckets[b] = buckets[group][b];
    endfunction

    function int unsigned distinct_members(logic [11:0] group);
      bit seen[logic [15:0]];
      for (int b = 0; b < BUCKET_COUNT; b++) seen[buckets[group][b]] = 1;
      return seen.num();
    endfunction

    function void member_list(logic [11:0] group, output logic [15:0] members[$]);
      bit seen[logic [15:0]];
      members.delete();
      for (int b = 0; b < BUCKET_COUNT; b++) begin
        if (!seen.exists(buckets[group][b])) begin
          seen[buckets[group][b]] = 1;
          members.push_back(buckets[group][b]);
        end
      end
    endfunction

    function bit is_member(logic [11:0] group, logic [15:0] hop);
      if (member_count[group] == 0) return 0;
      for (int b = 0; b < BUCKET_COUNT; b++) if (buckets[group][b] == hop) return 1;
      return 0;
    endfunction

    function void fill_group(logic [11:0] group, logic [15:0] hop);
      for (int b = 0; b < BUCKET_COUNT; b++) buckets[group][b] = hop;
      member_count[group] = 1;
    endfunction

    function void apply_hop(command_record record);
      beat_t head;
      logic [11:0] group;
      head  = record.beats[0];
      group = head[43:32];
      case (record.opcode)
        OP_NEXT_HOP_WRITE: begin
          record.effect = EFFECT_HOP;
          record.hop = head[47:32];
          record.old_known = hop_known[record.hop];
          record.old_data = hop_data[record.hop];
          hop_data[record.hop] = record.beats[1][63:0];
          hop_known[record.hop] = 1;
        end
        OP_BUCKET_WRITE: begin
          save_group(record, group);
          if (member_count[group] == 0) fill_group(group, head[66:51]);
          else begin
            buckets[group][head[50:44]] = head[66:51];
            member_count[group] = distinct_members(group);
          end
        end
        OP_MEMBER_ADD: member_add(record, group, head[59:44]);
        OP_MEMBER_REMOVE: member_remove(record, group, head[59:44]);
        OP_MEMBER_REPLACE: begin
          if (!is_member(group, head[59:44])) record.code = CODE_NOT_MEMBER;
          else if (is_member(group, head[75:60])) record.code = CODE_MEMBER_EXISTS;
          else begin
            save_group(record, group);
            for (int b = 0; b < BUCKET_COUNT; b++)
            if (buckets[group][b] == head[59:44]) buckets[group][b] = head[75:60];
          end
        end
        default: ;
      endcase
    endfunction

    function void member_add(command_record record, logic [11:0] group, logic [15:0] hop);
      int unsigned held  [logic [15:0]];
      int unsigned quota;
      if (member_count[group] == 0) begin
        save_group(record, group);
        fill_group(group, hop);
        return;
      end
      if (is_member(group, hop)) begin
        record.no_change = 1;
        return;
      end
      if (member_count[group] >= BUCKET_COUNT) begin
        record.code = CODE_GROUP_FULL;
        return;
      end
      save_group(record, group);
      quota = BUCKET_COUNT / (member_count[group] + 1);
      for (int b = 0; b < BUCKET_COUNT; b++) held[buckets[group][b]]++;
      held[hop] = 0;

      // Take from members above quota plus one first
      for (int b = 0; b < BUCKET_COUNT; b++) begin
        if (held[hop] < quota && held[buckets[group][b]] > quota + 1) begin
          held[buckets[group][b]]--;
          buckets[group][b] = hop;
          held[hop]++;
        end
      end
      for (int b = 0; b < BUCKET_COUNT; b++) begin
        if (held[hop] < quota && buckets[group][b] != hop && held[buckets[group][b]] == quota + 1) begin
          held[buckets[group][b]]--;
          buckets[group][b] = hop;
          held[hop]++;
        end
      end
      member_count[group]++;
    endfunction

    function void member_remove(command_record record, logic [11:0] group, logic [15:0] hop);
      logic [15:0] members[$];
      logic [15:0] remaining[$];
      int unsigned held[logic [15:0]];
      int unsigned quota;
      if (!is_member(group, hop)) begin
        record.code = CODE_NOT_MEMBER;
        return;
      end
      save_group(record, group);
      if (member_count[group] == 1) begin
        member_count[group] = 0;
        return;
      end
      member_list(group, members);
      foreach (members[i]) if (members[i] != hop) remaining.push_back(members[i]);
      quota = BUCKET_COUNT / (member_count[group] - 1);
      for (int b = 0; b < BUCKET_COUNT; b++) held[buckets[group][b]]++;

      // Hand out the buckets of the removed member in member order
      for (int b = 0; b < BUCKET_COUNT; b++) begin
        int choice;
        if (buckets[group][b] != hop) continue;
        choice = -1;
        foreach (remaining[i]) if (choice < 0 && held[remaining[i]] < quota) choice = i;
        if (choice < 0)
          foreach (remaining[i]) if (choice < 0 && held[remaining[i]] == quota) choice = i;
        if (choice < 0) choice = 0;
        buckets[group][b] = remaining[choice];
        held[remaining[choice]]++;
      end
      member_count[group]--;
    endfunction

    // Undo a route change that the design refused for capacity
    function void withdraw(command_record record);
      bit later;
      later = 0;
      foreach (history[i]) begin
        if (history[i].serial > record.serial && history[i].effect == EFFECT_ROUTE &&
            history[i].route == record.route && !later) begin
          later = 1;
          history[i].old_present = record.old_present;
          history[i].old_target = record.old_target;
          if (history[i].opcode == OP_ROUTE_DELETE)
            history[i].no_change = !record.old_present || hidden(record.route);
        end
      end
      if (!later) route_set(record.route, record.old_present, record.old_target);
      record.new_present = record.old_present;
      record.new_target = record.old_target;
      record.effect = EFFECT_NONE;
    endfunction

    // Completion leaving the port
    function void completion_seen(beat_t data, longint cycle);
      completion_fields_t seen;
      command_record record;
      int position;
      bit capacity;
      bit data_ok;
      string data_text;
      seen = data;
      position = -1;
      foreach (outstanding[i]) if (position < 0 && outstanding[i].tag == seen.tag) position = i;
      if (position < 0) begin
        check(0, $sformatf(
              "completion without a command: tag %0h opcode %0h code %0d",
              seen.tag,
              seen.opcode,
              seen.code
              ));
        return;
      end
      record = outstanding[position];

      // Ordering
      for (int i = 0; i < position; i++) begin
        check(outstanding[i].engine != ENGINE_BARRIER, $sformatf(
              "tag %0h completed ahead of an earlier barrier", seen.tag));
        if (record.engine inside {ENGINE_ROUTE, ENGINE_HOP, ENGINE_RULE, ENGINE_COUNTER} &&
            record.code == CODE_NONE)
          check(outstanding[i].engine != record.engine || outstanding[i].code != CODE_NONE,
                $sformatf(
                "tag %0h completed ahead of earlier tag %0h on its engine",
                seen.tag,
                outstanding[i].tag
                ));
      end
      if (record.engine == ENGINE_BARRIER)
        check(position == 0, $sformatf(
              "barrier tag %0h completed with %0d earlier commands open", seen.tag, position));

      // Capacity errors withdraw the change
      // Code 4 is reserved and never returned, so it is left to fail the
      // completion check below even where pool-full is allowed.
      capacity = record.engine == ENGINE_ROUTE && record.code == CODE_NONE &&
          seen.code == CODE_POOL_FULL;
      if (capacity) begin
        check(allow_capacity_errors, $sformatf(
              "tag %0h unexpected capacity error %0d", seen.tag, seen.code));
        record.pool_full_seen = 1;
        record.code = seen.code;
        record.no_change = 0;
        withdraw(record);
      end

      // Codes that the model cannot decide alone
      if (record.has_alternative && seen.code == record.alternative_code) record.code = seen.code;
      if (record.maybe_table_full && record.code == CODE_NONE && seen.code == CODE_TABLE_FULL) begin
        withdraw_insert(record);
        record.code = CODE_TABLE_FULL;
        table_full_optional++;
      end
      data_ok = seen.data == 0;
      if (record.engine == ENGINE_COUNTER && record.code == CODE_NONE && seen.code == CODE_NONE) begin
        check(counter_data_ok(record, data, data_text), $sformatf(
              "counter read tag %0h: %s", record.tag, data_text));
        data_ok = 1;
      end

      check(
          seen.opcode == record.opcode && seen.code == record.code &&
            seen.no_change == record.no_change && (seen.level == 0 || seen.code == CODE_POOL_FULL) &&
            seen.reserved == 0 && data_ok,
          $sformatf(
          "completion tag %0h: expected opcode %0h code %0d no-change %0d, seen opcode %0h code %0d no-change %0d level %0d data %h",
          record.tag,
          record.opcode,
          record.code,
          record.no_change,
          seen.opcode,
          seen.code,
          seen.no_change,
          seen.level,
          data[127:37]
          ));

      codes_seen[32'(seen.code)]++;
      code_of_tag[seen.tag] = seen.code;
      no_change_of_tag[seen.tag] = seen.no_change;
      data_of_tag[seen.tag] = seen.data;
      if (seen.no_change) no_change_seen[32'(seen.opcode)]++;

      // Register side effects
      if (seen.code != CODE_NONE) begin
        err_log = {seen.tag, seen.opcode, seen.code};
        if (err_count != '1) err_count++;
        irq_status[0] = 1;
      end
      irq_status[1] = 1;
      completions_sent++;

      if (trace)
        $display(
            "[%0t] trace: completion tag %0h code %0d no-change %0d at cycle %0d",
            $time,
            seen.tag,
            seen.code,
            seen.no_change,
            cycle
        );
      record.completed  = 1;
      record.done_cycle = cycle;
      outstanding.delete(position);
      prune();
    endfunction

    // Hash register write taken on the AW and W channels
    // The new value is certain only for keys that leave the intake buffer
    // after the write response, so until then every key may use either value.
    // The two youngest keys of each lane may still wait in the intake buffer.
    function void hash_write_taken(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
      if (!(address inside {REG_HASH_SEED, REG_HASH_ROTATE})) return;
      if (!hash_open) begin
        open_seed   = hash_seed;
        open_rotate = hash_rotate;
      end
      if (address == REG_HASH_SEED) begin
        for (int i = 0; i < 4; i++) if (strobe[i]) open_seed[8*i+:8] = data[8*i+:8];
      end else if (strobe[0]) open_rotate = data[4:0];
      hash_open = 1;
      for (int lane = 0; lane < 2; lane++) begin
        for (int i = lane_queue[lane].size() - 1; i >= 0 && i >= lane_queue[lane].size() - 2; i--) begin
          lane_queue[lane][i].other_valid  = 1;
          lane_queue[lane][i].other_seed   = open_seed;
          lane_queue[lane][i].other_rotate = open_rotate;
        end
      end
    endfunction

    // Register write seen at the write response
    function void register_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
      if (address inside {REG_HASH_SEED, REG_HASH_ROTATE}) hash_open = 0;
      case (address)
        REG_HASH_SEED: begin
          for (int i = 0; i < 4; i++) if (strobe[i]) hash_seed[8*i+:8] = data[8*i+:8];
        end
        REG_HASH_ROTATE: if (strobe[0]) hash_rotate = data[4:0];
        REG_IRQ_ENABLE: if (strobe[0]) irq_enable = data[1:0];
        REG_IRQ_STATUS: if (strobe[0]) irq_status = irq_status & ~data[1:0];
        default: ;
      endcase
    endfunction

    // Expected register contents, with the bits worth comparing
    function bit register_expect(logic [11:0] address, output logic [31:0] value,
                                 output logic [31:0] mask);
      value = '0;
      mask  = '1;
      case (address)
        REG_ID: value = ID_VALUE;
        REG_VERSION: value = VERSION_VALUE;
        REG_BUILD: value = acl_en ? BUILD_ACL_VALUE : BUILD_ROUTE_VALUE;
        REG_SIZES: value = SIZES_VALUE;
        REG_STATUS: begin
          value = STATUS_READY_VALUE;
          mask  = STATUS_READY_VALUE;
        end
        REG_ACL_STATE: begin
          if (acl_en) value = {16'(acl_rules.num()), 8'(staged_count), 7'd0, generation};
        end
        REG_ERR_LOG: value = err_log;
        REG_ERR_COUNT: value = err_count;
        REG_IRQ_STATUS: value = {30'd0, irq_status};
        REG_IRQ_ENABLE: value = {30'd0, irq_enable};
        REG_HASH_SEED: value = hash_seed;
        REG_HASH_ROTATE: value = {27'd0, hash_rotate};
        REG_LOOKUPS0: value = lookups[0];
        REG_LOOKUPS1: value = lookups[1];
        REG_COMMANDS: value = completions_sent;
        REG_EPOCH, REG_EPOCH_INFLIGHT0, REG_EPOCH_INFLIGHT1: mask = '0;
        default: begin
          if (address >= REG_NODE_USED && address < REG_NODE_USED + 12'h080 && address[1:0] == 0)
            mask = '0;
          else if (address >= 12'h180 && address < 12'h1C0 && address[1:0] == 0)
            mask = '0;
          else if (address >= REG_ACL_TUPLE && address < REG_ACL_TUPLE + 12'h080 && address[1:0] == 0)
            value = acl_en ? 32'(tuples[address[6:2]]) : '0;
          else return 0;
        end
      endcase
      return 1;
    endfunction

    function void report_cover();
      string text;
      $display(
          "cover: %0d results with a change in flight, %0d old and %0d new answers where they differ",
          ambiguous_results, old_answers, new_answers);
      text = "";
      foreach (codes_seen[code]) text = {text, $sformatf(" code %0d: %0d", code, codes_seen[code])};
      $display("cover: completions by code:%s", text);
      $display("cover: %0d results used the hash value of a write still in flight",
               other_hash_answers);
      text = "";
      foreach (no_change_seen[opcode])
      text = {text, $sformatf(" opcode %02h: %0d", opcode, no_change_seen[opcode])};
      $display("cover: no-change completions:%s", text);
      if (acl_en)
        $display(
            "cover: %0d results with a rule hit, %0d with a commit in flight, %0d old and %0d new views where they differ, %0d optional table full",
            acl_hits_seen, acl_ambiguous, acl_old_answers, acl_new_answers, table_full_optional);
    endfunction

    function bit idle();
      return outstanding.size() == 0 && lane_queue[0].size() == 0 && lane_queue[1].size() == 0;
    endfunction

    // Covering route of a prefix in the newest state
    function match_t covering_of(logic [9:0] vrf, logic family, logic [127:0] prefix,
                                 int unsigned length);
      route_override_t none[$];
      match_t covering;
      covering = '{found: 0, target: '0, length: 0};
      if (length == 0) return covering;
      return longest_match(vrf, family, prefix, length - 1, none);
    endfunction

    // A route is hidden when longer routes cover every address of it. Its
    // length then marks no trie entry, so a delete of it changes nothing.
    function bit hidden(route_key_t route);
      route_key_t  below  [$];
      int unsigned length;
      length = 32'(route[135:128]);
      if (length >= max_length(route[136])) return 0;
      foreach (routes[other]) begin
        if (other[146:136] == route[146:136] && 32'(other[135:128]) > length && mask_prefix(
                other[127:0], route[136], length
            ) == route[127:0])
          below.push_back(other);
      end
      if (below.size() == 0) return 0;
      return covered(
          route[146:137], route[136], route[127:0], length + 1, below, 0
      ) && covered(
          route[146:137], route[136], route[127:0], length + 1, below, 1
      );
    endfunction

    // Whether the routes in a list cover every address of one half of a prefix
    function bit covered(logic [9:0] vrf, logic family, logic [127:0] prefix, int unsigned length,
                         ref route_key_t candidates[$], input bit half);
      route_key_t contained[$];
      logic [127:0] half_prefix;
      int unsigned bit_index;
      bit_index = max_length(family) - length;
      half_prefix = prefix;
      half_prefix[bit_index] = half;
      foreach (candidates[i]) begin
        if (32'(candidates[i][135:128]) == length && candidates[i][127:0] == half_prefix) return 1;
        if (32'(candidates[i][135:128]) > length && mask_prefix(
                candidates[i][127:0], family, length
            ) == half_prefix)
          contained.push_back(candidates[i]);
      end
      if (contained.size() == 0 || length >= max_length(family)) return 0;
      return covered(
          vrf, family, half_prefix, length + 1, contained, 0
      ) && covered(
          vrf, family, half_prefix, length + 1, contained, 1
      );
    endfunction

    // Whether a delete of this route would find an entry of its length
    function bit delete_finds_nothing(logic [9:0] vrf, logic family, logic [127:0] prefix,
                                      int unsigned length);
      route_key_t route;
      target_t target;
      route = make_route_key(vrf, family, length, prefix);
      return !route_get(route, target) || hidden(route);
    endfunction

    function bit route_present(logic [9:0] vrf, logic family, logic [127:0] prefix,
                               int unsigned length);
      target_t target;
      return route_get(make_route_key(vrf, family, length, prefix), target);
    endfunction

  endclass

endpackage
