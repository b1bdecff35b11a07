// ACL host side of the testbench: rule matching, synthetic rule sets, and the
// decision-tree compiler that turns a rule list into cut-node rows and buckets.
package ilx_acl_pkg;
  import ilx_pkg::*;

  localparam int unsigned NUM_FIELDS = 7;
  localparam int unsigned LAST_CUT_LEVEL = CUT_LEVELS - 1;  // its cuts name buckets directly

  // Deterministic generator (xorshift64*), independent of the simulator's RNG.
  class ilx_acl_rng;
    logic [63:0] state;
    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction
    function logic [63:0] next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction
    function int unsigned below(int unsigned n);  // 0 .. n-1
      if (n <= 1) return 0;
      return int'(next64() % 64'(n));
    endfunction
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  function automatic int unsigned field_width(int unsigned field);
    case (field)
      ACL_FIELD_SRC: return SRC_W;
      ACL_FIELD_DST: return ADDR_W;
      ACL_FIELD_SPORT, ACL_FIELD_DPORT: return 16;
      ACL_FIELD_PROTO, ACL_FIELD_FLAGS: return 8;
      default: return 6;  // dscp
    endcase
  endfunction

  function automatic logic [127:0] key_field(ilx_key_t key, int unsigned field);
    case (field)
      ACL_FIELD_SRC: return 128'(key.src);
      ACL_FIELD_DST: return key.dst;
      ACL_FIELD_SPORT: return 128'(key.sport);
      ACL_FIELD_DPORT: return 128'(key.dport);
      ACL_FIELD_PROTO: return 128'(key.proto);
      ACL_FIELD_DSCP: return 128'(key.dscp);
      default: return 128'(key.tcp_flags);
    endcase
  endfunction

  function automatic logic [127:0] top_mask(int unsigned width, int unsigned len);
    /*verilator no_inline_task*/  // called at many sites: one copy
    logic [127:0] ones;
    ones = (width == 128) ? '1 : ((128'd1 << width) - 1);
    if (len == 0) return '0;
    return (ones << (width - len)) & ones;
  endfunction

  // Linear definition of a match (interface: ACL answer).
  function automatic bit rule_match(ilx_rule_t rule, ilx_key_t key);
    logic [127:0] src_mask, dst_mask;
    if (!rule.valid) return 0;
    if (rule.af_care && rule.af != key.af) return 0;
    src_mask = top_mask(SRC_W, rule.src_len);
    dst_mask = top_mask(ADDR_W, rule.dst_len);
    if (((128'(key.src) ^ 128'(rule.src_prefix)) & src_mask) != 0) return 0;
    if (((key.dst ^ rule.dst_prefix) & dst_mask) != 0) return 0;
    if (key.sport < rule.sport_lo || key.sport > rule.sport_hi) return 0;
    if (key.dport < rule.dport_lo || key.dport > rule.dport_hi) return 0;
    if (((key.proto ^ rule.proto) & rule.proto_mask) != 0) return 0;
    if (((key.dscp ^ rule.dscp) & rule.dscp_mask) != 0) return 0;
    if (((key.tcp_flags ^ rule.tcp_flags) & rule.tcp_flags_mask) != 0) return 0;
    return 1;
  endfunction

  typedef struct {
    bit                    hit;
    logic [ACTION_W-1:0]   action;
    logic [RULE_NUM_W-1:0] rule_num;
  } acl_answer_t;

  function automatic string answer_str(acl_answer_t a);
    return $sformatf("hit %0d action 0x%04h rule %0d", a.hit, a.action, a.rule_num);
  endfunction

  // Lowest prio wins; equal prio keeps the earlier rule in the list.
  function automatic acl_answer_t linear_scan(ref ilx_rule_t rules[$], input ilx_key_t key,
                                              input logic [ACTION_W-1:0] default_action);
    acl_answer_t ans;
    int best;
    best = -1;
    foreach (rules[i]) begin
      if (rule_match(rules[i], key) && (best < 0 || rules[i].prio < rules[best].prio)) best = i;
    end
    ans.hit = best >= 0;
    ans.action = (best >= 0) ? rules[best].action : default_action;
    ans.rule_num = (best >= 0) ? rules[best].rule_num : '0;
    return ans;
  endfunction

  // ---------------------------------------------------------------------------
  // Synthetic rule sets. Rules come in groups keyed by a destination block;
  // the blocks are disjoint, so a key meets one group plus the few broad rules
  // and no point is covered by more than RULES_PER_BUCKET rules.
  // ---------------------------------------------------------------------------
  localparam logic [15:0] SERVICE_PORTS[12] = '{
      16'd22,
      16'd25,
      16'd53,
      16'd80,
      16'd123,
      16'd179,
      16'd443,
      16'd514,
      16'd993,
      16'd3306,
      16'd5060,
      16'd8080
  };

  class ilx_acl_rule_gen;
    ilx_acl_rng  rng;
    int unsigned rules_per_bucket;
    int unsigned broad_rules;  // address-wildcard rules present in every bucket

    function new(longint unsigned seed, int unsigned rules_per_bucket_i);
      rng = new(seed);
      rules_per_bucket = rules_per_bucket_i;
      broad_rules = (rules_per_bucket_i >= 8) ? 2 : 1;
    endfunction

    function ilx_rule_t any_rule();
      ilx_rule_t r;
      r = '0;
      r.valid = 1;
      r.sport_hi = 16'hFFFF;
      r.dport_hi = 16'hFFFF;
      return r;
    endfunction

    // Ports: wildcard, one service port, or the ephemeral range.
    function void pick_ports(ref ilx_rule_t r);
      int unsigned pick;
      pick = rng.below(10);
      if (pick < 5) begin
        r.dport_lo = SERVICE_PORTS[rng.below(12)];
        r.dport_hi = r.dport_lo;
      end else if (pick < 7) begin
        r.dport_lo = 16'd1024;
        r.dport_hi = 16'hFFFF;
      end else if (pick < 8) begin
        r.dport_lo = 16'(rng.below(60000));
        r.dport_hi = r.dport_lo + 16'(rng.below(2000));
      end
      if (rng.chance(30)) begin
        r.sport_lo = 16'd1024;
        r.sport_hi = 16'hFFFF;
      end
    endfunction

    function void pick_l4(ref ilx_rule_t r);
      int unsigned pick;
      pick = rng.below(10);
      if (pick < 5) begin
        r.proto = 8'd6;
        r.proto_mask = 8'hFF;
      end else if (pick < 8) begin
        r.proto = 8'd17;
        r.proto_mask = 8'hFF;
      end else if (pick < 9) begin
        r.proto = 8'd1;
        r.proto_mask = 8'hFF;
      end
      if (rng.chance(10)) begin
        r.dscp = 6'(rng.below(64));
        r.dscp_mask = 6'h3F;
      end
      if (r.proto == 8'd6 && r.proto_mask != 0 && rng.chance(15)) begin
        r.tcp_flags = 8'h02;  // SYN
        r.tcp_flags_mask = 8'h12;  // SYN without ACK
      end
    endfunction

    // Group block: an IPv4 /16../24 in 10/8, 172.16/12, 192.168/16 or public
    // space kept clear of 2000::/3, or an IPv6 /32../48 in 2000::/3.
    function void pick_block(output bit is_v6, output logic [127:0] base, output int unsigned len);
      logic [63:0] hi;
      is_v6 = rng.chance(25);
      hi = rng.next64();
      if (!is_v6) begin
        logic [31:0] addr;
        addr = hi[31:0];
        case (rng.below(
            4
        ))
          0: addr[31:24] = 8'd10;
          1: addr[31:20] = 12'hAC1;  // 172.16/12
          2: addr[31:16] = 16'hC0A8;  // 192.168/16
          default: addr[31:29] = 3'b100 | 3'(rng.below(2));  // 128/2, no 2000::/3 overlap
        endcase
        len  = 16 + rng.below(9);
        base = {addr & 32'(top_mask(32, len)), 96'h0};
      end else begin
        hi[63:61] = 3'b001;
        len = 32 + rng.below(17);
        base = {hi & 64'(top_mask(64, len)), 64'h0};
      end
    endfunction

    function bit block_overlaps(logic [127:0] base, int unsigned len, ref logic [127:0] bases[$],
                                ref int unsigned lens[$]);
      foreach (bases[i]) begin
        int unsigned common;
        common = (len < lens[i]) ? len : lens[i];
        if (((base ^ bases[i]) & top_mask(128, common)) == 0) return 1;
      end
      return 0;
    endfunction

    // Rules 0..count-1 with unique priorities (so no two matching rules tie).
    function void make(int unsigned count, ref ilx_rule_t rules[$]);
      logic [127:0] bases[$];
      int unsigned lens[$];
      int unsigned prios[$];
      int unsigned group_cap;
      rules.delete();
      for (int p = 0; p < 4096; p++) prios.push_back(p);
      for (int i = 4095; i > 0; i--) begin
        int unsigned j, t;
        j = rng.below(i + 1);
        t = prios[i];
        prios[i] = prios[j];
        prios[j] = t;
      end
      // Broad rules: any address, narrow L4 match.
      for (int b = 0; b < broad_rules && rules.size() < count; b++) begin
        ilx_rule_t r;
        r = any_rule();
        r.proto = 8'd6;
        r.proto_mask = 8'hFF;
        r.dport_lo = (b == 0) ? 16'd23 : 16'd445;
        r.dport_hi = r.dport_lo;
        rules.push_back(r);
      end
      group_cap = rules_per_bucket - broad_rules;
      while (rules.size() < count) begin
        bit is_v6;
        logic [127:0] base;
        int unsigned len, group_size;
        do pick_block(is_v6, base, len); while (block_overlaps(base, len, bases, lens));
        bases.push_back(base);
        lens.push_back(len);
        group_size = 1 + rng.below(group_cap);
        for (int g = 0; g < group_size && rules.size() < count; g++) begin
          ilx_rule_t r;
          int unsigned dlen, full;
          r = any_rule();
          r.af_care = 1;
          r.af = is_v6;
          full = is_v6 ? 64 : 32;
          // Destination: the block or a more-specific inside it.
          dlen = len + ((g == 0) ? 0 : rng.below(full - len + 1));
          r.dst_len = 8'(dlen);
          r.dst_prefix = (base | ({rng.next64(), 64'h0} & ~top_mask(128, len))) &
              top_mask(128, dlen);
          // Source: any, or a prefix in a random block.
          if (rng.chance(50)) begin
            int unsigned slen;
            slen = is_v6 ? 16 + rng.below(49) : 8 + rng.below(25);
            r.src_len = 7'(slen);
            r.src_prefix = rng.next64() & 64'(top_mask(64, slen));
          end
          if (rng.chance(20)) r.af_care = 0;  // address-family wildcard
          pick_ports(r);
          pick_l4(r);
          rules.push_back(r);
        end
      end
      foreach (rules[i]) begin
        rules[i].prio = PRIO_W'(prios[i]);
        rules[i].rule_num = RULE_NUM_W'(i);
        rules[i].action = ACTION_W'(rng.below(65536));
      end
    endfunction

    // A key inside rule r (random where the rule is wildcard), or a random key.
    function ilx_key_t key_for(ref ilx_rule_t rules[$], input int unsigned hit_percent);
      ilx_rule_t r;
      r = '0;
      if (rules.size() != 0) r = rules[rng.below(rules.size())];
      return key_for_rule(r, rules.size() != 0 && rng.chance(hit_percent));
    endfunction

    function ilx_key_t key_for_rule(ilx_rule_t r, bit inside_rule);
      ilx_key_t key;
      logic [127:0] rnd_dst;
      logic [63:0] rnd_src;
      key = '0;
      rnd_dst = {rng.next64(), rng.next64()};
      rnd_src = rng.next64();
      key.af = rng.below(2);
      key.dst = rnd_dst;
      key.src = rnd_src;
      key.sport = 16'(rng.below(65536));
      key.dport = rng.chance(50) ? SERVICE_PORTS[rng.below(12)] : 16'(rng.below(65536));
      key.proto = rng.chance(80) ? (rng.chance(60) ? 8'd6 : 8'd17) : 8'(rng.below(256));
      key.dscp = 6'(rng.below(64));
      key.tcp_flags = 8'(rng.below(256));
      if (!inside_rule) return key;
      if (r.af_care) key.af = r.af;
      key.dst = (r.dst_prefix & top_mask(128, r.dst_len)) | (rnd_dst & ~top_mask(128, r.dst_len));
      key.src = (r.src_prefix & 64'(top_mask(64, r.src_len))) |
          (rnd_src & ~64'(top_mask(64, r.src_len)));
      key.sport = r.sport_lo + 16'(rng.below(32'(r.sport_hi - r.sport_lo) + 1));
      key.dport = r.dport_lo + 16'(rng.below(32'(r.dport_hi - r.dport_lo) + 1));
      key.proto = (r.proto & r.proto_mask) | (key.proto & ~r.proto_mask);
      key.dscp = (r.dscp & r.dscp_mask) | (key.dscp & ~r.dscp_mask);
      key.tcp_flags = (r.tcp_flags & r.tcp_flags_mask) | (key.tcp_flags & ~r.tcp_flags_mask);
      return key;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Decision-tree compiler
  // ---------------------------------------------------------------------------
  // Region of a tree node: the field bits fixed by the cuts above it. Port
  // fields are cut from the top down only, so their region is an interval.
  typedef struct {
    logic [127:0] fix_mask[NUM_FIELDS];
    logic [127:0] fix_val[NUM_FIELDS];
  } acl_region_t;

  // A rule's admissible values of a cut window: care-mask form for prefix and
  // masked fields, an interval for ports.
  typedef struct {
    bit          is_range;
    int unsigned care;
    int unsigned value;
    int unsigned lo;
    int unsigned hi;
  } acl_window_compat_t;

  typedef struct {
    int unsigned field;
    int unsigned lsb;
    int unsigned nbits;
  } acl_window_t;

  typedef struct {
    int unsigned pool;   // 0..5 cut bank, 6 rule rows
    int unsigned order;
    int unsigned base;   // from the ACL_ALLOC completion
  } acl_block_t;

  typedef struct {
    int unsigned   level;
    int unsigned   row;
    ilx_cut_node_t node;
  } acl_node_write_t;

  typedef struct {
    int unsigned bank;
    int unsigned row;
    ilx_rule_t   rule;
  } acl_rule_write_t;

  class ilx_acl_tree_node;
    ilx_acl_kind_e kind;
    int unsigned level;
    acl_window_t win_a, win_b;  // win_b.nbits 0: single field
    ilx_acl_tree_node children[$];
    int unsigned bucket;  // leaf
    int unsigned block;  // cut: index of the child array block
    int unsigned row;  // this node's row in its level's bank
  endclass

  class ilx_acl_compiler;
    int unsigned rules_per_bucket;
    int unsigned max_rows_per_level;  // cut rows one tree may take per bank
    int unsigned max_buckets;
    string error;  // compile error, empty when fine

    // Compiled image
    ilx_acl_tree_node top;  // null for a root of kind leaf or empty
    ilx_acl_root_t root;
    int unsigned bucket_rules[$][$];  // per bucket: rule indices (priority order)
    acl_block_t blocks[$];
    int unsigned rows_used[CUT_LEVELS];
    int unsigned bucket_block_first;  // blocks[bucket_block_first..] hold buckets
    ilx_rule_t rules[$];

    int unsigned node_limit = 200000;  // bounds the retries
    int unsigned nodes_built;
    int unsigned bits_per_level = 3;  // cut bits a level is expected to resolve
    int unsigned width_span = 0;  // cut widths tried below the target
    // Levels that may cut: 5 leaves level 5 to leaves, 6 lets level-5 cuts name buckets.
    // compile() tries 5 first and goes deeper only when the rules need it.
    int unsigned cut_levels = CUT_LEVELS - 1;
    int unsigned min_cut_bits = 0;  // narrowest cut target (full width on the last pass)
    bit allow_deep = 1;
    ilx_acl_tree_node deep_cuts[$];  // level-5 cuts: child i is bucket row base | i
    int unsigned leaf_sets[$][$];  // distinct leaf rule sets
    int unsigned set_index[string];
    ilx_acl_tree_node leaf_nodes[$];

    function new(int unsigned rules_per_bucket_i, int unsigned max_rows_per_level_i = 2048,
                 int unsigned max_buckets_i = 512);
      rules_per_bucket = rules_per_bucket_i;
      max_rows_per_level = max_rows_per_level_i;
      max_buckets = max_buckets_i;
    endfunction

    // ---- rule vs. region and window -----------------------------------------
    function automatic void rule_cover(ilx_rule_t r, int unsigned field, output logic [127:0] care,
                                       output logic [127:0] value);
      case (field)
        ACL_FIELD_SRC: begin
          care  = top_mask(SRC_W, r.src_len);
          value = 128'(r.src_prefix);
        end
        ACL_FIELD_DST: begin
          care  = top_mask(ADDR_W, r.dst_len);
          value = r.dst_prefix;
        end
        ACL_FIELD_PROTO: begin
          care  = 128'(r.proto_mask);
          value = 128'(r.proto);
        end
        ACL_FIELD_DSCP: begin
          care  = 128'(r.dscp_mask);
          value = 128'(r.dscp);
        end
        ACL_FIELD_FLAGS: begin
          care  = 128'(r.tcp_flags_mask);
          value = 128'(r.tcp_flags);
        end
        default: begin
          care  = '0;
          value = '0;
        end
      endcase
      value &= care;
    endfunction

    function automatic void port_range(ilx_rule_t r, int unsigned field, output int unsigned lo,
                                       output int unsigned hi);
      lo = (field == ACL_FIELD_SPORT) ? r.sport_lo : r.dport_lo;
      hi = (field == ACL_FIELD_SPORT) ? r.sport_hi : r.dport_hi;
    endfunction

    function automatic bit is_port(int unsigned field);
      return field == ACL_FIELD_SPORT || field == ACL_FIELD_DPORT;
    endfunction

    function automatic void region_interval(acl_region_t region, int unsigned field,
                                            output int unsigned lo, output int unsigned hi);
      lo = int'(region.fix_val[field][15:0]);
      hi = int'(region.fix_val[field][15:0] | ~region.fix_mask[field][15:0]);
    endfunction

    function automatic acl_window_compat_t window_compat(ilx_rule_t r, acl_region_t region,
                                                         acl_window_t w);
      acl_window_compat_t c;
      logic [127:0] care, value;
      int unsigned wmask;
      wmask = (1 << w.nbits) - 1;
      c = '{default: 0};
      if (is_port(w.field)) begin
        int unsigned lo, hi, rlo, rhi;
        port_range(r, w.field, lo, hi);
        region_interval(region, w.field, rlo, rhi);
        if (lo < rlo) lo = rlo;
        if (hi > rhi) hi = rhi;
        c.is_range = 1;
        c.lo = (lo >> w.lsb) & wmask;
        c.hi = (hi >> w.lsb) & wmask;
      end else begin
        rule_cover(r, w.field, care, value);
        c.care  = int'(care >> w.lsb) & wmask;
        c.value = int'(value >> w.lsb) & wmask;
      end
      return c;
    endfunction

    function automatic bit compat_has(acl_window_compat_t c, int unsigned v);
      if (c.is_range) return v >= c.lo && v <= c.hi;
      return (v & c.care) == c.value;
    endfunction

    function automatic bit rule_in_region(ilx_rule_t r, acl_region_t region);
      logic [127:0] care, value;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (region.fix_mask[f] == 0) continue;
        if (is_port(f)) begin
          int unsigned lo, hi, rlo, rhi;
          port_range(r, f, lo, hi);
          region_interval(region, f, rlo, rhi);
          if (hi < rlo || lo > rhi) return 0;
        end else begin
          rule_cover(r, f, care, value);
          if (((value ^ region.fix_val[f]) & care & region.fix_mask[f]) != 0) return 0;
        end
      end
      return 1;
    endfunction

    // ---- candidate windows ----------------------------------------------------
    // First bit (from the top) not yet fixed where the rules that care disagree.
    function automatic int first_split_bit(ref int unsigned ids[$], input acl_region_t region,
                                           input int unsigned field);
      int unsigned width;
      width = field_width(field);
      if (is_port(field)) begin
        int unsigned free_bits, rlo, rhi;
        bit differs;
        free_bits = width - $countones(region.fix_mask[field]);
        if (free_bits == 0) return -1;
        region_interval(region, field, rlo, rhi);
        differs = 0;
        // Useful when some rule covers part of the region's interval.
        foreach (ids[i]) begin
          int unsigned lo, hi;
          port_range(rules[ids[i]], field, lo, hi);
          if (lo > rlo || hi < rhi) begin
            differs = 1;
            break;
          end
        end
        return differs ? int'(free_bits) - 1 : -1;
      end
      for (int bitpos = width - 1; bitpos >= 0; bitpos--) begin
        bit seen0, seen1;
        if (region.fix_mask[field][bitpos]) continue;
        seen0 = 0;
        seen1 = 0;
        foreach (ids[i]) begin
          logic [127:0] care, value;
          rule_cover(rules[ids[i]], field, care, value);
          if (care[bitpos]) begin
            if (value[bitpos]) seen1 = 1;
            else seen0 = 1;
          end
          if (seen0 && seen1) return bitpos;
        end
      end
      return -1;
    endfunction

    // Window of n free bits from top bit `start` down (stops at a fixed bit).
    function automatic bit make_window(acl_region_t region, int unsigned field, int start,
                                       int unsigned nbits, output acl_window_t w);
      w.field = field;
      w.nbits = nbits;
      if (start - int'(nbits) + 1 < 0) return 0;
      w.lsb = start - nbits + 1;
      for (int b = 0; b < nbits; b++) if (region.fix_mask[field][w.lsb+b]) return 0;
      return 1;
    endfunction

    // Child rule counts for a cut; returns the largest.
    function automatic int unsigned count_children(
        ref int unsigned ids[$], input acl_region_t region, input acl_window_t wa,
        input acl_window_t wb, ref int unsigned counts[$]);
      int unsigned nchild, best;
      nchild = 1 << (wa.nbits + wb.nbits);
      counts.delete();
      for (int i = 0; i < nchild; i++) counts.push_back(0);
      foreach (ids[i]) begin
        acl_window_compat_t ca, cb;
        ca = window_compat(rules[ids[i]], region, wa);
        if (wb.nbits != 0) cb = window_compat(rules[ids[i]], region, wb);
        for (int a = 0; a < (1 << wa.nbits); a++) begin
          if (!compat_has(ca, a)) continue;
          if (wb.nbits == 0) counts[a]++;
          else
            for (int b = 0; b < (1 << wb.nbits); b++)
            if (compat_has(cb, b)) counts[(a<<wb.nbits)|b]++;
        end
      end
      best = 0;
      foreach (counts[i]) if (counts[i] > best) best = counts[i];
      return best;
    endfunction

    function automatic int unsigned clog2(int unsigned n);
      int unsigned r;
      r = 0;
      while ((1 << r) < n) r++;
      return r;
    endfunction

    // Cost (x100) of a child of n rules with `levels_below` cut levels under
    // it: rule copies, heavier when the bits it still needs crowd the levels
    // left. Leaves are packed into shared buckets later, so part-filled
    // leaves cost little.
    function automatic int unsigned child_cost(int unsigned n, int unsigned levels_below);
      int unsigned need, over;
      if (n <= rules_per_bucket) return n * 100;
      if (levels_below == 0) return n * 100000;
      need = clog2((n + rules_per_bucket - 1) / rules_per_bucket);
      over = (need > bits_per_level * levels_below) ? need - bits_per_level * levels_below : 0;
      return n * (120 + 200 * over);
    endfunction

    function automatic int unsigned extra_tops(int unsigned level, int unsigned field);
      if (level != cut_levels - 1 || is_port(field)) return 1;
      return CUT_MAX_BITS;
    endfunction

    // Pick the cut for a node: the fewest estimated buckets plus rows, among
    // cuts that make progress. Returns 0 when none does.
    function automatic bit choose_cut(ref int unsigned ids[$], input acl_region_t region,
                                      input int unsigned level, input int unsigned widen,
                                      output acl_window_t best_a, output acl_window_t best_b);
      int unsigned top_field[$];
      int top_bit[$];
      int unsigned target, best_cost;
      int unsigned counts[$];
      bit found;
      acl_window_t none;
      none = '{field: 0, lsb: 0, nbits: 0};
      // Spread the bits still needed over the cut levels left; try widths
      // up to that.
      begin
        int unsigned need, levels_left;
        need = clog2((ids.size() + rules_per_bucket - 1) / rules_per_bucket);
        levels_left = cut_levels - level;
        target = (need + levels_left - 1) / levels_left + 1 + widen;
      end
      if (target < min_cut_bits) target = min_cut_bits;
      if (level == cut_levels - 1) target = CUT_MAX_BITS;
      if (target > CUT_MAX_BITS) target = CUT_MAX_BITS;
      // Windows start at each field's first split bit; at the last cut level
      // also a few bits lower, since that cut has to finish the job.
      for (int f = 0; f < NUM_FIELDS; f++) begin
        int split;
        split = first_split_bit(ids, region, f);
        if (split < 0) continue;
        for (int top = split; top >= 0 && top > split - int'(extra_tops(level, f)); top--) begin
          if (region.fix_mask[f][top]) break;
          top_field.push_back(f);
          top_bit.push_back(top);
        end
      end
      found = 0;
      best_cost = '1;
      // The last cut takes the narrowest width that finishes.
      for (
          int total = (target > width_span && level != cut_levels - 1) ? target - width_span : 1;
          total <= target;
          total++
      ) begin
        for (int ia = 0; ia < top_field.size(); ia++) begin
          for (int na = 1; na <= total; na++) begin
            acl_window_t wa, wb;
            int unsigned mx, cost;
            if (!make_window(region, top_field[ia], top_bit[ia], na, wa)) continue;
            for (int ib = ia; ib < top_field.size(); ib++) begin
              if (na == total) begin
                if (ib != ia) break;
                wb = none;
              end else begin
                if (ib == ia || top_field[ib] == top_field[ia]) continue;
                if (!make_window(region, top_field[ib], top_bit[ib], total - na, wb)) continue;
              end
              mx = count_children(ids, region, wa, wb, counts);
              if (mx >= ids.size()) continue;
              cost = 10 * counts.size();
              foreach (counts[i]) cost += child_cost(counts[i], cut_levels - level - 1);
              if (!found || cost < best_cost) begin
                found = 1;
                best_cost = cost;
                best_a = wa;
                best_b = wb;
              end
            end
          end
        end
        // Last level: the first width with a cut that leaves only leaves.
        if (level == cut_levels - 1 && found && best_cost < 100000) break;
      end
      return found;
    endfunction

    function automatic string ids_key(ref int unsigned ids[$]);
      string s;
      s = "";
      foreach (ids[i]) s = {s, $sformatf("%0d,", ids[i])};
      return s;
    endfunction

    // Distinct leaf rule sets; node.bucket holds the set index until packing.
    function automatic int unsigned leaf_set(ref int unsigned ids[$]);
      int unsigned sorted[$];
      string key;
      sorted = ids;
      sorted.sort();
      key = ids_key(sorted);
      if (set_index.exists(key)) return set_index[key];
      set_index[key] = leaf_sets.size();
      leaf_sets.push_back(sorted);
      return leaf_sets.size() - 1;
    endfunction

    // A bucket may hold rules outside a leaf's region: such a rule matches no
    // key that reaches the leaf. So leaves share a bucket while the union of
    // their rules fits (first fit, largest sets first, most overlap wins).
    function automatic void pack_buckets();
      int unsigned order[$];
      int unsigned set_bucket[$];
      bit in_bucket[$][int unsigned];
      bit live[int unsigned];
      bucket_rules.delete();
      foreach (leaf_sets[i]) set_bucket.push_back(0);
      foreach (leaf_nodes[i]) live[leaf_nodes[i].bucket] = 1;
      if (top == null && leaf_sets.size() != 0) live[0] = 1;  // root is the leaf
      foreach (live[i]) order.push_back(i);
      order.sort() with (-int'(leaf_sets[item].size()));
      foreach (order[k]) begin
        int unsigned set_id, best, best_union;
        set_id = order[k];
        best = '1;
        best_union = '1;
        foreach (bucket_rules[b]) begin
          int unsigned union_size;
          union_size = bucket_rules[b].size();
          foreach (leaf_sets[set_id][j])
          if (!in_bucket[b].exists(leaf_sets[set_id][j])) union_size++;
          if (union_size <= rules_per_bucket && union_size < best_union) begin
            best = b;
            best_union = union_size;
            if (union_size == bucket_rules[b].size()) break;
          end
        end
        if (best == '1) begin
          int unsigned empty[$];
          bit none_in[int unsigned];
          best = bucket_rules.size();
          bucket_rules.push_back(empty);
          in_bucket.push_back(none_in);
        end
        foreach (leaf_sets[set_id][j]) begin
          if (!in_bucket[best].exists(leaf_sets[set_id][j])) begin
            in_bucket[best][leaf_sets[set_id][j]] = 1;
            bucket_rules[best].push_back(leaf_sets[set_id][j]);
          end
        end
        set_bucket[set_id] = best;
      end
      foreach (bucket_rules[b]) bucket_rules[b].sort() with (rules[item].prio);
      foreach (leaf_nodes[i]) leaf_nodes[i].bucket = set_bucket[leaf_nodes[i].bucket];
    endfunction

    // Builds the subtree of rules `ids` in `region`; null when it cannot be
    // separated within the levels left. A failed subtree is rebuilt with wider
    // cuts at its root before the failure goes up.
    function automatic ilx_acl_tree_node build(ref int unsigned ids[$], input acl_region_t region,
                                               input int unsigned level);
      ilx_acl_tree_node node;
      acl_window_t wa, wb;
      node = new();
      node.level = level;
      nodes_built++;
      node.kind = ACL_KIND_EMPTY;
      if (ids.size() == 0) return node;
      if (ids.size() <= rules_per_bucket) begin
        node.kind   = ACL_KIND_LEAF;
        node.bucket = leaf_set(ids);
        return node;
      end
      if (nodes_built > node_limit) return null;
      for (int widen = 0; widen <= int'(CUT_MAX_BITS); widen++) begin
        bit failed;
        if (level >= cut_levels || !choose_cut(ids, region, level, widen, wa, wb)) break;
        node.kind  = ACL_KIND_CUT;
        node.win_a = wa;
        node.win_b = wb;
        node.children.delete();
        failed = 0;
        for (int child = 0; child < (1 << (wa.nbits + wb.nbits)); child++) begin
          acl_region_t sub;
          int unsigned bits_a, bits_b;
          int unsigned child_ids[$];
          ilx_acl_tree_node sub_node;
          child_ids.delete();  // block locals are not re-created per iteration here
          bits_a = child >> wb.nbits;
          bits_b = child & ((1 << wb.nbits) - 1);
          sub = region;
          sub.fix_mask[wa.field] |= ((128'd1 << wa.nbits) - 1) << wa.lsb;
          sub.fix_val[wa.field] |= 128'(bits_a) << wa.lsb;
          if (wb.nbits != 0) begin
            sub.fix_mask[wb.field] |= ((128'd1 << wb.nbits) - 1) << wb.lsb;
            sub.fix_val[wb.field] |= 128'(bits_b) << wb.lsb;
          end
          foreach (ids[i]) if (rule_in_region(rules[ids[i]], sub)) child_ids.push_back(ids[i]);
          sub_node = build(child_ids, sub, level + 1);
          if (sub_node == null) begin
            failed = 1;
            break;
          end
          node.children.push_back(sub_node);
        end
        if (!failed) return node;
        if (wa.nbits + wb.nbits == CUT_MAX_BITS) break;
      end
      if (error == "")
        error = $sformatf(
            "%0d rules at level %0d cannot be separated (first rule %0d)", ids.size(), level, ids[0]
        );
      return null;
    endfunction

    // Rows per level and the leaves, once the tree stands. The children of a level-5 cut
    // are not cut rows but the bucket rows of its block, so they stay out of the packing.
    function automatic void collect(ilx_acl_tree_node node);
      if (node.kind == ACL_KIND_LEAF) leaf_nodes.push_back(node);
      if (node.kind != ACL_KIND_CUT) return;
      if (node.level == LAST_CUT_LEVEL) begin
        deep_cuts.push_back(node);
        return;
      end
      rows_used[node.level+1] += 1 << (node.win_a.nbits + node.win_b.nbits);
      foreach (node.children[i]) collect(node.children[i]);
    endfunction

    // Rule rows the image takes: packed buckets plus the blocks of level-5 cuts.
    function int unsigned bucket_rows();
      int unsigned n;
      n = bucket_rules.size();
      foreach (deep_cuts[i]) n += 1 << (deep_cuts[i].win_a.nbits + deep_cuts[i].win_b.nbits);
      return n;
    endfunction

    // One attempt at the current depth and width settings.
    function bit compile_once(ref int unsigned ids[$], input logic [ACTION_W-1:0] default_action);
      acl_region_t region;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        region.fix_mask[f] = '0;
        region.fix_val[f]  = '0;
      end
      error = "";
      bucket_rules.delete();
      leaf_sets.delete();
      set_index.delete();
      leaf_nodes.delete();
      deep_cuts.delete();
      blocks.delete();
      nodes_built = 0;
      foreach (rows_used[l]) rows_used[l] = 0;
      top = null;
      root = '0;
      root.valid = 1;
      root.default_action = default_action;
      if (ids.size() == 0) root.kind = ACL_KIND_EMPTY;
      else if (ids.size() <= rules_per_bucket) begin
        root.kind = ACL_KIND_LEAF;
        void'(leaf_set(ids));
      end else begin
        root.kind = ACL_KIND_CUT;
        top = build(ids, region, 0);
        if (top == null) return 0;
        error = "";  // failures below were repaired by wider cuts
        rows_used[0] = 1;
        collect(top);
      end
      // Leaf sets of abandoned subtrees stay in leaf_sets; only live ones pack.
      pack_buckets();
      foreach (rows_used[l])
      if (rows_used[l] > max_rows_per_level)
        error = $sformatf("level %0d needs %0d rows", l, rows_used[l]);
      if (bucket_rows() > max_buckets) error = $sformatf("%0d bucket rows needed", bucket_rows());
      if (error != "") return 0;
      plan_blocks();
      return 1;
    endfunction

    // Compile rules (every rule valid; rule_num and prio set). Returns 1 on success; error
    // says why not. Five cut levels first, then six (level-5 cuts); each with the estimated
    // widths, then at full width, which separates long chains of nested prefixes that the
    // count-based estimate misses.
    function bit compile(ref ilx_rule_t rules_i[$], input logic [ACTION_W-1:0] default_action);
      int unsigned ids[$];
      string first_error;
      rules = rules_i;
      foreach (rules[i]) ids.push_back(i);
      first_error = "";
      for (int levels = CUT_LEVELS - 1; levels <= CUT_LEVELS; levels++) begin
        if (levels == CUT_LEVELS && !allow_deep) break;
        cut_levels = levels;
        for (int full = 0; full < 2; full++) begin
          min_cut_bits = full ? CUT_MAX_BITS : 0;
          if (compile_once(ids, default_action)) return 1;
          if (first_error == "") first_error = error;
        end
      end
      error = first_error;
      return 0;
    endfunction

    // ---- memory plan -----------------------------------------------------------
    // Child arrays of cuts at levels 0..4 go to the next level's cut bank; a level-5 cut's
    // array is a block of rule rows.
    function automatic void plan_node_blocks(ilx_acl_tree_node node);
      if (node.kind != ACL_KIND_CUT) return;
      node.block = blocks.size();
      blocks.push_back('{pool: (node.level == LAST_CUT_LEVEL) ? ACL_POOL_RULE : node.level + 1,
                       order: node.win_a.nbits + node.win_b.nbits, base: 0});
      if (node.level == LAST_CUT_LEVEL) return;
      foreach (node.children[i]) plan_node_blocks(node.children[i]);
    endfunction

    function automatic void plan_blocks();
      int unsigned left;
      if (top != null) begin
        blocks.push_back('{pool: 0, order: 0, base: 0});
        plan_node_blocks(top);
      end
      // Buckets in power-of-two blocks, largest first.
      bucket_block_first = blocks.size();
      left = bucket_rules.size();
      for (int order = MAX_ORDER; order >= 0; order--) begin
        while (left >= (1 << order)) begin
          blocks.push_back('{pool: ACL_POOL_RULE, order: order, base: 0});
          left -= 1 << order;
        end
      end
    endfunction

    // Row of bucket b once block bases are known.
    function automatic int unsigned bucket_row(int unsigned bucket);
      int unsigned first;
      first = 0;
      for (int i = bucket_block_first; i < blocks.size(); i++) begin
        if (bucket < first + (1 << blocks[i].order)) return blocks[i].base + (bucket - first);
        first += 1 << blocks[i].order;
      end
      return 0;
    endfunction

    function automatic ilx_cut_node_t node_word(ilx_acl_tree_node node);
      ilx_cut_node_t w;
      w = '0;
      w.kind = node.kind;
      if (node.kind == ACL_KIND_CUT) begin
        w.field_a = ilx_acl_field_e'(node.win_a.field);
        w.lsb_a = 7'(node.win_a.lsb);
        w.nbits_a = 3'(node.win_a.nbits);
        w.field_b = ilx_acl_field_e'(node.win_b.field);
        w.lsb_b = 7'(node.win_b.lsb);
        w.nbits_b = 3'(node.win_b.nbits);
        w.child_base = CUT_PTR_W'(blocks[node.block].base);
      end else if (node.kind == ACL_KIND_LEAF) begin
        w.child_base = CUT_PTR_W'(bucket_row(node.bucket));
      end
      return w;
    endfunction

    // Rules of one bucket row, in priority order; unused banks hold invalid rules.
    function automatic void push_bucket(int unsigned row, ref int unsigned ids[$],
                                        ref acl_rule_write_t rule_writes[$]);
      int unsigned sorted[$];
      sorted = ids;
      sorted.sort() with (rules[item].prio);
      for (int bank = 0; bank < rules_per_bucket; bank++) begin
        ilx_rule_t r;
        r = '0;
        if (bank < sorted.size()) r = rules[sorted[bank]];
        rule_writes.push_back('{bank: bank, row: row, rule: r});
      end
    endfunction

    function automatic void emit_node(ilx_acl_tree_node node, ref acl_node_write_t writes[$],
                                      ref acl_rule_write_t rule_writes[$]);
      if (node.kind != ACL_KIND_CUT) return;
      if (node.level == LAST_CUT_LEVEL) begin
        // Every row of the block, empty children included: the cut reads them all.
        foreach (node.children[i]) begin
          int unsigned ids[$];
          if (node.children[i].kind == ACL_KIND_LEAF) ids = leaf_sets[node.children[i].bucket];
          node.children[i].row = blocks[node.block].base | i;
          push_bucket(node.children[i].row, ids, rule_writes);
        end
        return;
      end
      foreach (node.children[i]) begin
        node.children[i].row = blocks[node.block].base | i;
        writes.push_back('{level: node.level + 1, row: node.children[i].row,
                         node: node_word(node.children[i])});
      end
      foreach (node.children[i]) emit_node(node.children[i], writes, rule_writes);
    endfunction

    // After the bases are filled in: every cut row of the new tree (including
    // empty children, since RAM holds no meaning after reset), the buckets and the root.
    function void emit(ref acl_node_write_t node_writes[$], ref acl_rule_write_t rule_writes[$]);
      node_writes.delete();
      rule_writes.delete();
      if (top != null) begin
        top.row = blocks[0].base;
        node_writes.push_back('{level: 0, row: top.row, node: node_word(top)});
        emit_node(top, node_writes, rule_writes);
        root.row = CUT_PTR_W'(top.row);
      end else if (root.kind == ACL_KIND_LEAF) begin
        root.row = CUT_PTR_W'(bucket_row(0));
      end
      foreach (bucket_rules[b]) push_bucket(bucket_row(b), bucket_rules[b], rule_writes);
    endfunction

    function int unsigned total_rule_copies();
      int unsigned n;
      n = 0;
      foreach (bucket_rules[b]) n += bucket_rules[b].size();
      foreach (deep_cuts[i])
      foreach (deep_cuts[i].children[c])
      if (deep_cuts[i].children[c].kind == ACL_KIND_LEAF)
        n += leaf_sets[deep_cuts[i].children[c].bucket].size();
      return n;
    endfunction

    // Deepest cut level of the compiled tree (-1 without cuts).
    function int deepest_cut();
      int d;
      d = (top == null) ? -1 : 0;
      for (int l = 1; l < CUT_LEVELS; l++) if (rows_used[l] != 0) d = l - 1;  // cut above
      if (deep_cuts.size() != 0) d = LAST_CUT_LEVEL;
      return d;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Memory image of the ACL banks as the host wrote them, with a tree walk per
  // the ACL format. Used to check the compiler's output before it is sent.
  // ---------------------------------------------------------------------------
  class ilx_acl_image;
    int unsigned rules_per_bucket;
    ilx_cut_node_t cut_mem[CUT_LEVELS][int unsigned];
    ilx_rule_t rule_mem[MAX_RULE_BANKS][int unsigned];

    function new(int unsigned rules_per_bucket_i);
      rules_per_bucket = rules_per_bucket_i;
    endfunction

    function void write_node(int unsigned level, int unsigned row, ilx_cut_node_t node);
      cut_mem[level][row] = node;
    endfunction

    function void write_rule(int unsigned bank, int unsigned row, ilx_rule_t rule);
      rule_mem[bank][row] = rule;
    endfunction

    function automatic int unsigned cut_bits(ilx_key_t key, ilx_acl_field_e field, int unsigned lsb,
                                             int unsigned nbits);
      logic [127:0] v;
      v = key_field(key, field) >> lsb;
      return int'(v) & ((1 << nbits) - 1);
    endfunction

    // Rows the last walk read: cut rows per level (-1 when not read) and the bucket.
    int path_rows[CUT_LEVELS];
    int path_bucket;

    // Returns 0 when the walk reads an unwritten row (a compiler fault).
    function automatic bit walk(ilx_acl_root_t root, ilx_key_t key, output acl_answer_t ans,
                                output string why);
      ilx_cut_node_t node;
      int unsigned row, bucket, best_prio;
      int best_bank;
      ans.hit = 0;
      ans.action = root.default_action;
      ans.rule_num = 0;
      why = "";
      foreach (path_rows[l]) path_rows[l] = -1;
      path_bucket = -1;
      if (!root.valid) begin
        ans.action = 0;
        return 1;
      end
      if (root.kind == ACL_KIND_EMPTY) return 1;
      if (root.kind == ACL_KIND_LEAF) bucket = root.row[RULE_ROW_W-1:0];
      else begin
        row = root.row;
        for (int level = 0; level < CUT_LEVELS; level++) begin
          if (!cut_mem[level].exists(row)) begin
            why = $sformatf("unwritten cut row %0d at level %0d", row, level);
            return 0;
          end
          node = cut_mem[level][row];
          path_rows[level] = row;
          if (node.kind == ACL_KIND_EMPTY) return 1;
          if (node.kind == ACL_KIND_LEAF) begin
            bucket = node.child_base[RULE_ROW_W-1:0];
            break;
          end
          row = node.child_base |
              ((cut_bits(key, node.field_a, node.lsb_a, node.nbits_a) << node.nbits_b) |
               cut_bits(key, node.field_b, node.lsb_b, node.nbits_b));
          // A level-5 cut names its bucket: child_base | {bits_a, bits_b}.
          if (level == LAST_CUT_LEVEL) begin
            bucket = row;
            break;
          end
        end
      end
      best_bank   = -1;
      best_prio   = 0;
      path_bucket = bucket;
      for (int bank = 0; bank < rules_per_bucket; bank++) begin
        ilx_rule_t r;
        if (!rule_mem[bank].exists(bucket)) begin
          why = $sformatf("unwritten rule row %0d in bank %0d", bucket, bank);
          return 0;
        end
        r = rule_mem[bank][bucket];
        if (rule_match(r, key) && (best_bank < 0 || r.prio < best_prio)) begin
          best_bank = bank;
          best_prio = r.prio;
        end
      end
      if (best_bank >= 0) begin
        ans.hit = 1;
        ans.action = rule_mem[best_bank][bucket].action;
        ans.rule_num = rule_mem[best_bank][bucket].rule_num;
      end
      return 1;
    endfunction
  endclass

endpackage
