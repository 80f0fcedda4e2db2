// ECMP group reference model

package gr_nhop_upd_model_pkg;
  import gr_pkg::*;

  typedef logic [NH_W-1:0] nh_index_t;
  typedef nh_index_t group_buckets_t[BUCKETS];

  typedef struct {
    error_e code;
    logic   no_change;
  } outcome_t;

  class gr_nhop_upd_model;
    nh_index_t                   buckets               [GROUPS] [BUCKETS];
    int unsigned                 member_count          [GROUPS];
    logic        [NH_DATA_W-1:0] nh_data[int unsigned];

    function new();
      reset();
    endfunction

    // Forget every member, keep the buckets
    function void reset();
      foreach (member_count[group]) begin
        member_count[group] = 0;
      end
    endfunction

    function void load_group(int unsigned group, group_buckets_t values);
      foreach (values[bucket]) begin
        buckets[group][bucket] = values[bucket];
      end
    endfunction

    // Distinct next hops in bucket order with their bucket counts
    function void members(int unsigned group, ref nh_index_t list[$], ref int unsigned shares[$]);
      list.delete();
      shares.delete();
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        int position[$];
        position = list.find_first_index(x) with (x == buckets[group][bucket]);
        if (position.size() == 0) begin
          list.push_back(buckets[group][bucket]);
          shares.push_back(1);
        end else begin
          shares[position[0]]++;
        end
      end
    endfunction

    function bit is_member(int unsigned group, nh_index_t nh);
      nh_index_t   list  [$];
      int unsigned shares[$];
      if (member_count[group] == 0) begin
        return 1'b0;
      end
      members(group, list, shares);
      foreach (list[position]) begin
        if (list[position] == nh) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void fill(int unsigned group, nh_index_t nh);
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        buckets[group][bucket] = nh;
      end
      member_count[group] = 1;
    endfunction

    function outcome_t member_add(int unsigned group, nh_index_t nh);
      nh_index_t   list  [$];
      int unsigned shares[$];
      int unsigned share;
      int unsigned taken;
      if (member_count[group] == 0) begin
        fill(group, nh);
        return '{ERR_NONE, 1'b0};
      end
      if (is_member(group, nh)) begin
        return '{ERR_NONE, 1'b1};
      end
      members(group, list, shares);
      if (list.size() == BUCKETS) begin
        return '{ERR_GROUP_FULL, 1'b0};
      end
      share = BUCKETS / (list.size() + 1);
      taken = 0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
          int position[$];
          position = list.find_first_index(x) with (x == buckets[group][bucket]);
          if (position.size() == 0 || taken >= share) begin
            continue;
          end
          if ((pass == 0 && shares[position[0]] > share + 1)
              || (pass == 1 && shares[position[0]] == share + 1)) begin
            buckets[group][bucket] = nh;
            shares[position[0]]--;
            taken++;
          end
        end
      end
      member_count[group] = list.size() + 1;
      return '{ERR_NONE, 1'b0};
    endfunction

    function outcome_t member_remove(int unsigned group, nh_index_t nh);
      nh_index_t   list  [$];
      int unsigned shares[$];
      int unsigned share;
      if (!is_member(group, nh)) begin
        return '{ERR_NOT_MEMBER, 1'b0};
      end
      members(group, list, shares);
      if (list.size() == 1) begin
        member_count[group] = 0;
        return '{ERR_NONE, 1'b0};
      end
      foreach (list[position]) begin
        if (list[position] == nh) begin
          list.delete(position);
          shares.delete(position);
          break;
        end
      end
      share = BUCKETS / list.size();
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        int chosen;
        if (buckets[group][bucket] != nh) begin
          continue;
        end
        chosen = -1;
        foreach (list[position]) begin
          if (chosen < 0 && shares[position] < share) begin
            chosen = position;
          end
        end
        foreach (list[position]) begin
          if (chosen < 0 && shares[position] == share) begin
            chosen = position;
          end
        end
        if (chosen < 0) begin
          $error("model: no receiver for bucket %0d of group %0d", bucket, group);
          chosen = 0;
        end
        buckets[group][bucket] = list[chosen];
        shares[chosen]++;
      end
      member_count[group] = list.size();
      return '{ERR_NONE, 1'b0};
    endfunction

    function outcome_t member_replace(int unsigned group, nh_index_t old_nh, nh_index_t new_nh);
      if (!is_member(group, old_nh)) begin
        return '{ERR_NOT_MEMBER, 1'b0};
      end
      if (is_member(group, new_nh)) begin
        return '{ERR_MEMBER_EXISTS, 1'b0};
      end
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        if (buckets[group][bucket] == old_nh) begin
          buckets[group][bucket] = new_nh;
        end
      end
      return '{ERR_NONE, 1'b0};
    endfunction

    function outcome_t bucket_write(int unsigned group, int unsigned bucket, nh_index_t nh);
      nh_index_t   list  [$];
      int unsigned shares[$];
      if (member_count[group] == 0) begin
        fill(group, nh);
        return '{ERR_NONE, 1'b0};
      end
      buckets[group][bucket] = nh;
      members(group, list, shares);
      member_count[group] = list.size();
      return '{ERR_NONE, 1'b0};
    endfunction

    // Apply one command and return its expected completion
    function outcome_t execute(cmd_t command);
      unique case (command.opcode)
        OP_NH_WRITE: begin
          nh_data[int'(command.nh_index)] = command.nh_data;
          return '{ERR_NONE, 1'b0};
        end
        OP_ECMP_BUCKET:
        return bucket_write(int'(command.group), int'(command.bucket), command.nh_index);
        OP_ECMP_ADD: return member_add(int'(command.group), command.member);
        OP_ECMP_REMOVE: return member_remove(int'(command.group), command.member);
        OP_ECMP_REPLACE:
        return member_replace(int'(command.group), command.member, command.member_new);
        default: return '{ERR_BAD_OPCODE, 1'b0};
      endcase
    endfunction

  endclass

endpackage
