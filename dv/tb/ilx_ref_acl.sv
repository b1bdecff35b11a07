// ACL reference model: each table's rule list at every epoch, answered by a
// linear priority scan (independent of the tree and the buckets).
package ilx_ref_acl_pkg;
  import ilx_pkg::*;
  import ilx_acl_pkg::*;

  // A rule with its masks spread into 64-bit words for a quick compare.
  typedef struct {
    longint unsigned src_val, src_mask;
    longint unsigned dst_hi_val, dst_hi_mask, dst_lo_val, dst_lo_mask;
    int unsigned sport_lo, sport_hi, dport_lo, dport_hi;
    int unsigned proto_val, proto_mask, dscp_val, dscp_mask, flags_val, flags_mask;
    bit af_care, af;
    int unsigned prio;
    int unsigned position;  // in the list: breaks equal priorities
    logic [ACTION_W-1:0] action;
    logic [RULE_NUM_W-1:0] rule_num;
  } ref_rule_t;

  class ilx_ref_acl_version;
    int unsigned epoch;  // in force from this epoch on
    bit valid;  // flipped valid at least once
    logic [ACTION_W-1:0] default_action;
    ref_rule_t rules[$];  // ascending prio, list order among equals
  endclass

  class ilx_ref_acl;
    int unsigned num_tables;
    ilx_ref_acl_version history[][$];  // per table, ascending epoch

    function new(int unsigned num_tables_i = DEF_ACL_TABLES);
      ilx_ref_acl_version empty;
      num_tables = num_tables_i;
      history = new[num_tables];
      for (int t = 0; t < num_tables; t++) begin
        empty = new();
        empty.epoch = 0;
        empty.valid = 0;
        empty.default_action = '0;
        history[t].push_back(empty);
      end
    endfunction

    // After reset every table is invalid again.
    function void reset(int unsigned epoch);
      for (int t = 0; t < num_tables; t++) begin
        ilx_ref_acl_version empty;
        empty = new();
        empty.epoch = epoch;
        history[t].delete();
        history[t].push_back(empty);
      end
    endfunction

    static function ref_rule_t spread(ilx_rule_t r);
      ref_rule_t f;
      logic [127:0] dst_mask;
      logic [63:0] src_mask;
      src_mask = (r.src_len == 0) ? 64'h0 : ~64'h0 << (64 - r.src_len);
      dst_mask = (r.dst_len == 0) ? 128'h0 : ~128'h0 << (128 - r.dst_len);
      f.src_mask = src_mask;
      f.src_val = r.src_prefix & src_mask;
      f.dst_hi_mask = dst_mask[127:64];
      f.dst_lo_mask = dst_mask[63:0];
      f.dst_hi_val = r.dst_prefix[127:64] & dst_mask[127:64];
      f.dst_lo_val = r.dst_prefix[63:0] & dst_mask[63:0];
      f.sport_lo = r.sport_lo;
      f.sport_hi = r.sport_hi;
      f.dport_lo = r.dport_lo;
      f.dport_hi = r.dport_hi;
      f.proto_mask = r.proto_mask;
      f.proto_val = r.proto & r.proto_mask;
      f.dscp_mask = r.dscp_mask;
      f.dscp_val = r.dscp & r.dscp_mask;
      f.flags_mask = r.tcp_flags_mask;
      f.flags_val = r.tcp_flags & r.tcp_flags_mask;
      f.af_care = r.af_care;
      f.af = r.af;
      f.prio = r.prio;
      f.action = r.action;
      f.rule_num = r.rule_num;
      return f;
    endfunction

    // Table `table_id` holds `rules` (invalid ones are dropped) from `epoch`
    // on: the epoch an ACL_FLIP completion carries.
    function void set_table(int unsigned table_id, int unsigned epoch, ref ilx_rule_t rules[$],
                            input logic [ACTION_W-1:0] default_action, input bit valid = 1);
      ilx_ref_acl_version v;
      v = new();
      v.epoch = epoch;
      v.valid = valid;
      v.default_action = default_action;
      foreach (rules[i]) begin
        ref_rule_t f;
        if (!rules[i].valid) continue;
        f = spread(rules[i]);
        f.position = i;
        v.rules.push_back(f);
      end
      v.rules.sort() with (longint'(item.prio) * 65536 + item.position);
      while (history[table_id].size() > 1 && history[table_id][$].epoch >= epoch)
      void'(history[table_id].pop_back());
      history[table_id].push_back(v);
    endfunction

    function ilx_ref_acl_version version_at(int unsigned table_id, int unsigned epoch);
      for (int i = history[table_id].size() - 1; i >= 0; i--)
      if (history[table_id][i].epoch <= epoch) return history[table_id][i];
      return history[table_id][0];
    endfunction

    // Epochs in (lo, hi] at which the table changed.
    function void changes_between(int unsigned table_id, int unsigned lo, int unsigned hi,
                                  ref int unsigned epochs[$]);
      foreach (history[table_id][i])
      if (history[table_id][i].epoch > lo && history[table_id][i].epoch <= hi)
        epochs.push_back(history[table_id][i].epoch);
    endfunction

    static function bit fast_match(ref_rule_t f, ilx_key_t key);
      if (f.af_care && f.af != key.af) return 0;
      if (((key.src ^ f.src_val) & f.src_mask) != 0) return 0;
      if (((key.dst[127:64] ^ f.dst_hi_val) & f.dst_hi_mask) != 0) return 0;
      if (((key.dst[63:0] ^ f.dst_lo_val) & f.dst_lo_mask) != 0) return 0;
      if (key.sport < f.sport_lo || key.sport > f.sport_hi) return 0;
      if (key.dport < f.dport_lo || key.dport > f.dport_hi) return 0;
      if (((key.proto ^ f.proto_val) & f.proto_mask) != 0) return 0;
      if (((key.dscp ^ f.dscp_val) & f.dscp_mask) != 0) return 0;
      if (((key.tcp_flags ^ f.flags_val) & f.flags_mask) != 0) return 0;
      return 1;
    endfunction

    // The answer at `epoch`; bad_table for a table never flipped valid.
    function acl_answer_t answer(int unsigned table_id, ilx_key_t key, int unsigned epoch,
                                 output bit bad_table);
      acl_answer_t ans;
      ilx_ref_acl_version v;
      ans.hit = 0;
      ans.rule_num = '0;
      ans.action = '0;
      bad_table = table_id >= num_tables;
      if (bad_table) return ans;
      v = version_at(table_id, epoch);
      bad_table = !v.valid;
      if (bad_table) return ans;
      ans.action = v.default_action;
      foreach (v.rules[i]) begin
        if (fast_match(v.rules[i], key)) begin
          ans.hit = 1;
          ans.action = v.rules[i].action;
          ans.rule_num = v.rules[i].rule_num;
          break;
        end
      end
      return ans;
    endfunction

    // Does the result's ACL part equal the model at `epoch`?
    function bit result_ok(ilx_key_t key, ilx_result_t res, int unsigned epoch, output string why);
      acl_answer_t ans;
      bit bad;
      ans = answer(key.acl_table, key, epoch, bad);
      why = "";
      if (res.errors.bad_acl_table != bad || res.acl_hit != ans.hit || res.acl_action != ans.action ||
          res.acl_rule != ans.rule_num) begin
        why = $sformatf(
            "epoch %0d expected bad %0d %s, got bad %0d hit %0d action 0x%04h rule %0d",
            epoch,
            bad,
            answer_str(
                ans
            ),
            res.errors.bad_acl_table,
            res.acl_hit,
            res.acl_action,
            res.acl_rule
        );
        return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
