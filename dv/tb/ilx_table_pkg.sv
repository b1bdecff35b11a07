// Synthetic route table (fixed seed, internet-like lengths, clustered placement) and the
// layout model that predicts the words each bank holds for a route set. The model is
// described in Synthetic route table.
package ilx_table_pkg;
  import ilx_pkg::*;

  typedef struct {
    logic [VRF_W-1:0] vrf;
    bit af;
    int unsigned len;
    logic [PREFIX_W-1:0] prefix;  // MSB-aligned, bits past len zero
    logic [NH_W-1:0] nh;
  } tbl_route_t;

  typedef struct {
    int unsigned len;
    int unsigned weight;  // per 10,000
  } tbl_len_weight_t;

  function automatic logic [63:0] tbl_mask(logic [63:0] value, int unsigned len);
    if (len == 0) return '0;
    if (len >= 64) return value;
    return value & ~(64'hFFFF_FFFF_FFFF_FFFF >> len);
  endfunction

  class ilx_table_rng;
    logic [63:0] state;
    function new(longint unsigned seed);
      state = seed ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 64'h1;
    endfunction
    function logic [63:0] next64();  // xorshift64*
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction
    function int unsigned below(int unsigned n);
      if (n <= 1) return 0;
      return int'(next64() % 64'(n));
    endfunction
  endclass

  // A Yule process over blocks: a prefix opens a new block with probability 1/p_den, else
  // joins one in proportion to the prefixes it already holds. A placement that turns out
  // to be a duplicate is undone (undo_new), so only placed prefixes count.
  class ilx_block_set;
    logic [63:0] base[$];
    int unsigned draws[$];  // block index of every placed prefix
    ilx_block_set sub[$];  // hot blocks inside each block

    function int unsigned pick(ilx_table_rng rng, int unsigned p_den, output bit is_new);
      is_new = draws.size() == 0 || rng.below(p_den) == 0;
      if (is_new) return base.size();
      return draws[rng.below(draws.size())];
    endfunction
  endclass

  // Per-family placement parameters (Synthetic route table, Placement).
  typedef struct {
    int unsigned cluster_len;
    int unsigned cluster_p_den;
    int unsigned hot_len;
    int unsigned hot_p_den;
  } tbl_place_t;

  class ilx_table_gen;
    // sizes
    int unsigned n_v4_vrf0 = 100_000;
    int unsigned n_v6_vrf0 = 25_000;
    int unsigned n_v4_vpn = 20_000;
    int unsigned n_v6_vpn = 5_000;
    int unsigned n_vpn_vrfs = 511;  // VRFs 1..n
    longint unsigned seed = 1;

    ilx_table_rng rng;
    bit seen[logic [83:0]];
    bit used_cluster[logic [64:0]];  // {af, base} of IPv4/IPv6 VRF 0 clusters
    ilx_block_set vrf0_sets[2];
    ilx_block_set vpn_sets[logic [12:0]];
    longint unsigned vpn_cum[$];  // cumulative VRF weights

    static function void hist_v4_vrf0(ref tbl_len_weight_t h[$]);
      h = '{
          '{8, 2},
          '{9, 2},
          '{10, 4},
          '{11, 10},
          '{12, 25},
          '{13, 45},
          '{14, 75},
          '{15, 100},
          '{16, 140},
          '{17, 100},
          '{18, 170},
          '{19, 300},
          '{20, 430},
          '{21, 460},
          '{22, 1000},
          '{23, 950},
          '{24, 6187}
      };
    endfunction

    static function void hist_v6_vrf0(ref tbl_len_weight_t h[$]);
      h = '{
          '{20, 5},
          '{24, 10},
          '{28, 30},
          '{29, 600},
          '{30, 80},
          '{31, 50},
          '{32, 1800},
          '{33, 100},
          '{34, 100},
          '{35, 70},
          '{36, 300},
          '{37, 50},
          '{38, 100},
          '{39, 60},
          '{40, 500},
          '{41, 60},
          '{42, 120},
          '{43, 50},
          '{44, 700},
          '{45, 100},
          '{46, 250},
          '{47, 250},
          '{48, 4555},
          '{52, 10},
          '{56, 30},
          '{64, 20}
      };
    endfunction

    static function void hist_v4_vpn(ref tbl_len_weight_t h[$]);
      h = '{
          '{16, 200},
          '{20, 300},
          '{22, 500},
          '{23, 500},
          '{24, 4500},
          '{26, 300},
          '{27, 300},
          '{28, 200},
          '{29, 200},
          '{30, 1500},
          '{32, 1500}
      };
    endfunction

    static function void hist_v6_vpn(ref tbl_len_weight_t h[$]);
      h = '{'{32, 200}, '{40, 300}, '{48, 3000}, '{56, 2000}, '{64, 4500}};
    endfunction

    function int unsigned pick_len(ref tbl_len_weight_t h[$]);
      int unsigned r, acc;
      r   = rng.below(10_000);
      acc = 0;
      foreach (h[i]) begin
        acc += h[i].weight;
        if (r < acc) return h[i].len;
      end
      return h[$].len;
    endfunction

    // Unicast IPv4 first octet: 1..223 except 10 and 127.
    function logic [7:0] unicast_octet();
      logic [7:0] o;
      do o = 8'(1 + rng.below(223)); while (o == 8'd10 || o == 8'd127);
      return o;
    endfunction

    function logic [63:0] rir_block_addr();
      int unsigned r;
      logic [63:0] rnd;
      rnd = rng.next64();
      r   = rng.below(100);
      if (r < 10) return {16'h2001, rnd[47:0]};
      if (r < 35) return {12'h240, rnd[51:0]};
      if (r < 60) return {12'h260, rnd[51:0]};
      if (r < 65) return {12'h280, rnd[51:0]};
      if (r < 95) return {12'h2A0, rnd[51:0]};
      return {12'h2C0, rnd[51:0]};
    endfunction

    function logic [63:0] private_v4_addr();
      int unsigned r;
      logic [63:0] rnd;
      rnd = rng.next64();
      r   = rng.below(100);
      if (r < 60) return {8'd10, rnd[55:0]};
      if (r < 85) return {12'hAC1, rnd[51:0]};
      return {16'hC0A8, rnd[47:0]};
    endfunction

    function logic [63:0] new_cluster_base(bit vpn, bit af, int unsigned cluster_len);
      logic [63:0] b;
      if (vpn) begin
        if (af) b = {8'hFD, 56'(rng.next64())};
        else b = private_v4_addr();
        return tbl_mask(b, cluster_len);
      end
      do begin
        if (af) b = rir_block_addr();
        else b = {unicast_octet(), 56'(rng.next64())};
        b = tbl_mask(b, cluster_len);
      end while (used_cluster.exists(
          {af, b}
      ));
      used_cluster[{af, b}] = 1;
      return b;
    endfunction

    // Address of a clustered prefix: cluster, then hot block, then random bits below. The
    // picks are kept in last_* until keep_placement() or drop_placement().
    ilx_block_set last_set, last_hot;
    int unsigned last_cluster, last_block;
    bit last_new_cluster, last_new_block, last_af;

    function logic [63:0] clustered_addr(ilx_block_set set, bit vpn, bit af, tbl_place_t pl);
      ilx_block_set hot;
      last_set = set;
      last_af = af;
      last_cluster = set.pick(rng, pl.cluster_p_den, last_new_cluster);
      if (last_new_cluster) begin
        set.base.push_back(new_cluster_base(vpn, af, pl.cluster_len));
        hot = new();
        set.sub.push_back(hot);
      end
      hot = set.sub[last_cluster];
      last_hot = hot;
      last_block = hot.pick(rng, pl.hot_p_den, last_new_block);
      if (last_new_block)
        hot.base.push_back(tbl_mask(
                           set.base[last_cluster] | (rng.next64() >> pl.cluster_len), pl.hot_len));
      return hot.base[last_block] | (rng.next64() >> pl.hot_len);
    endfunction

    function void keep_placement();
      last_set.draws.push_back(last_cluster);
      last_hot.draws.push_back(last_block);
      last_set = null;
    endfunction

    function void drop_placement();
      if (last_new_block) void'(last_hot.base.pop_back());
      if (last_new_cluster) begin
        if (used_cluster.exists({last_af, last_set.base[$]}))
          used_cluster.delete({last_af, last_set.base[$]});
        void'(last_set.base.pop_back());
        void'(last_set.sub.pop_back());
      end
      last_set = null;
    endfunction

    function void settle_placement(bit added);
      if (last_set == null) return;  // not a clustered placement
      if (added) keep_placement();
      else drop_placement();
    endfunction

    function logic [VRF_W-1:0] pick_vpn_vrf();
      longint unsigned r;
      int lo, hi;
      r  = rng.next64() % vpn_cum[$];
      lo = 0;
      hi = vpn_cum.size() - 1;
      while (lo < hi) begin  // first index with cum > r
        int mid;
        mid = (lo + hi) / 2;
        if (vpn_cum[mid] > r) hi = mid;
        else lo = mid + 1;
      end
      return VRF_W'(lo + 1);
    endfunction

    function void add_unique(ref tbl_route_t routes[$], input logic [VRF_W-1:0] vrf, input bit af,
                             input int unsigned len, input logic [63:0] addr, output bit added);
      tbl_route_t r;
      logic [83:0] key;
      r.vrf = vrf;
      r.af = af;
      r.len = len;
      r.prefix = tbl_mask(addr, len);
      key = {vrf, af, 7'(len), r.prefix};
      added = !seen.exists(key);
      if (!added) return;
      seen[key] = 1;
      r.nh = NH_W'(1 + rng.below((1 << NH_W) - 1));
      routes.push_back(r);
    endfunction

    function void make(ref tbl_route_t routes[$]);
      tbl_len_weight_t h4[$], h6[$], hv4[$], hv6[$];
      tbl_place_t v4_pl, v6_pl, vpn4_pl, vpn6_pl;
      rng = new(seed);
      routes.delete();
      seen.delete();
      used_cluster.delete();
      vpn_sets.delete();
      vpn_cum.delete();
      foreach (vrf0_sets[i]) vrf0_sets[i] = new();
      hist_v4_vrf0(h4);
      hist_v6_vrf0(h6);
      hist_v4_vpn(hv4);
      hist_v6_vpn(hv6);
      v4_pl   = '{cluster_len: 16, cluster_p_den: 24, hot_len: 20, hot_p_den: 4};
      v6_pl   = '{cluster_len: 32, cluster_p_den: 8, hot_len: 40, hot_p_den: 2};
      vpn4_pl = '{cluster_len: 16, cluster_p_den: 16, hot_len: 24, hot_p_den: 3};
      vpn6_pl = '{cluster_len: 48, cluster_p_den: 8, hot_len: 56, hot_p_den: 2};
      for (int v = 1; v <= n_vpn_vrfs; v++)
      vpn_cum.push_back((vpn_cum.size() ? vpn_cum[$] : 0) + 64'(1_000_000 / v));
      // VRF 0
      for (int af = 0; af < 2; af++) begin
        int unsigned want;
        want = af ? n_v6_vrf0 : n_v4_vrf0;
        for (int i = 0; i < want; i++) begin
          bit added;
          int unsigned len;
          len = af ? pick_len(h6) : pick_len(h4);
          do begin  // a duplicate is placed again; its length stays
            logic [63:0] addr;
            if (af == 0 && len <= 16) addr = {unicast_octet(), 56'(rng.next64())};
            else if (af == 1 && len <= 32) addr = rir_block_addr();
            else addr = clustered_addr(vrf0_sets[af], 0, af, af ? v6_pl : v4_pl);
            add_unique(routes, '0, af, len, addr, added);
            settle_placement(added);
          end while (!added);
        end
      end
      // VPN VRFs
      if (n_vpn_vrfs != 0) begin
        for (int af = 0; af < 2; af++) begin
          int unsigned want;
          want = af ? n_v6_vpn : n_v4_vpn;
          for (int i = 0; i < want; i++) begin
            bit added;
            int unsigned len;
            logic [VRF_W-1:0] vrf;
            len = af ? pick_len(hv6) : pick_len(hv4);
            vrf = pick_vpn_vrf();
            if (!vpn_sets.exists({vrf, 1'(af)})) vpn_sets[{vrf, 1'(af)}] = new();
            do begin  // a duplicate is placed again; its length and VRF stay
              logic [63:0] addr;
              addr = clustered_addr(vpn_sets[{vrf, 1'(af)}], 1, af, af ? vpn6_pl : vpn4_pl);
              add_unique(routes, vrf, af, len, addr, added);
              settle_placement(added);
            end while (!added);
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Layout model: words per bank for a route set (architecture, Table fit)
  // ---------------------------------------------------------------------------
  class ilx_table_layout;
    // node key {vrf 12, af 1, level 4, path bits 64}
    int unsigned node_prefixes[logic [80:0]];
    int unsigned node_children[logic [80:0]];

    static function logic [80:0] node_key(logic [VRF_W-1:0] vrf, bit af, int unsigned level,
                                          logic [63:0] prefix);
      return {vrf, af, 4'(level), tbl_mask(prefix, STRIDE * level)};
    endfunction

    static function int unsigned pow2_ceil(int unsigned n);
      int unsigned p;
      p = 1;
      while (p < n) p <<= 1;
      return p;
    endfunction

    function void clear();
      node_prefixes.delete();
      node_children.delete();
    endfunction

    // One route of length >= 1 (length 0 lives in the VRF entry); routes are distinct.
    function void add(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix);
      int unsigned level;
      if (len == 0) return;
      level = (len + STRIDE - 1) / STRIDE - 1;
      for (int unsigned l = 0; l <= level; l++) begin
        logic [80:0] k;
        k = node_key(vrf, af, l, prefix);
        if (!node_prefixes.exists(k)) begin
          node_prefixes[k] = 0;
          node_children[k] = 0;
          if (l > 0) node_children[node_key(vrf, af, l-1, prefix)]++;
        end
      end
      node_prefixes[node_key(vrf, af, level, prefix)]++;
    endfunction

    // words[p] for the route pools 0..11 (node banks, result bank), scratch excluded.
    function void words(output int unsigned w[NUM_LPM_POOLS]);
      foreach (w[p]) w[p] = 0;
      foreach (node_prefixes[k]) begin
        int unsigned level, m, n;
        level = k[67:64];
        m = node_prefixes[k];
        n = node_children[k];
        if (level == 0) w[0] += 1;  // the root: a 1-word array
        if (n != 0) w[level+1] += pow2_ceil(n);
        if (m != 0) w[POOL_RESULT] += pow2_ceil((m + LANES - 1) / LANES);
      end
    endfunction

    function int unsigned node_count();
      return node_prefixes.num();
    endfunction
  endclass

  localparam int unsigned NODE_SCRATCH_WORDS = 64;
  localparam int unsigned RESULT_SCRATCH_WORDS = 32;

  function automatic int unsigned scratch_words(int unsigned pool);
    return (pool == POOL_RESULT) ? RESULT_SCRATCH_WORDS : NODE_SCRATCH_WORDS;
  endfunction

endpackage
