// Exact-match testbench key sets: keys that share candidate rows (solved over GF(2) from the
// H3 matrices) and the fixed-seed synthetic host and label table of the targets.
package ilx_em_keyset_pkg;
  import ilx_pkg::NH_W;
  import ilx_em_pkg::*;
  import ilx_em_hash_model_pkg::*;

  // ---------------------------------------------------------------------------
  // splitmix64: the same sequence on every simulator, apart from the run seed
  // ---------------------------------------------------------------------------
  class em_rng;
    logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed;
    endfunction

    function logic [63:0] next64();
      logic [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // 0 .. n-1 (n well below 2^32, so the bias is negligible)
    function int unsigned below(int unsigned n);
      return int'(next64() % 64'(n));
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [EM_HKEY_W-1:0] bits142();
      logic [191:0] words;
      words = {next64(), next64(), next64()};
      return words[EM_HKEY_W-1:0];
    endfunction
  endclass

  typedef struct packed {
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;
    logic [EM_VALUE_W-1:0] value;     // masked
    logic [NH_W-1:0]       next_hop;
    logic [EM_DATA_W-1:0]  data;
  } em_gen_entry_t;

  typedef struct packed {
    logic [EM_WAY_W-1:0] way;
    logic [EM_ROW_W-1:0] row;
  } em_place_t;

  function automatic ilx_em_hkey_t em_entry_hkey(em_gen_entry_t e);
    return em_hash_key(e.kind, e.table_id, e.value);
  endfunction

  // Hash-key bits that a key of this kind may vary: its value bits, and the table when
  // asked; never the kind.
  function automatic logic [EM_HKEY_W-1:0] em_free_bits(ilx_em_kind_e kind, bit vary_table);
    logic [EM_HKEY_W-1:0] mask;
    mask = '0;
    mask[EM_VALUE_W-1:0] = em_hash_mask_value(kind, '1);
    if (vary_table) mask[EM_VALUE_W+:EM_TABLE_W] = '1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Keys with chosen candidate rows. H3 is linear in the key: row_w(base ^ x) =
  // row_w(base) ^ M_w x, so keys with given rows in some ways are the solutions x (over
  // the free bits) of a linear system, found by Gauss-Jordan elimination.
  // ---------------------------------------------------------------------------
  class em_collider;
    em_matrix_set_t set;
    int unsigned num_rows;
    int unsigned row_bits;
    em_rng rng;
    bit used[logic [EM_HKEY_W-1:0]];  // keys handed out, never repeated

    function new(em_matrix_set_t matrices, int unsigned rows_per_way, logic [63:0] seed);
      set = matrices;
      num_rows = rows_per_way;
      row_bits = $clog2(rows_per_way);
      rng = new(seed);
    endfunction

    // After an EM_REHASH the testbench passes the new matrices.
    function void set_matrices(em_matrix_set_t matrices);
      set = matrices;
    endfunction

    function ilx_em_rows_t rows_of(ilx_em_hkey_t hkey);
      ilx_em_rows_t rows;
      rows = em_rows(set, hkey);
      for (int unsigned w = 0; w < EM_WAYS; w++) rows[w] = rows[w] & EM_ROW_W'(num_rows - 1);
      return rows;
    endfunction

    function ilx_em_rows_t random_rows();
      ilx_em_rows_t rows;
      for (int unsigned w = 0; w < EM_WAYS; w++) rows[w] = EM_ROW_W'(rng.below(num_rows));
      return rows;
    endfunction

    // count new distinct keys equal to base outside free, whose rows in the ways of
    // way_mask are target; 0 when the system has no solution or too few keys exist.
    function bit solve_keys(ilx_em_hkey_t base, logic [EM_HKEY_W-1:0] free,
                            logic [EM_WAYS-1:0] way_mask, ilx_em_rows_t target, int unsigned count,
                            ref ilx_em_hkey_t keys[$]);
      logic [EM_HKEY_W-1:0] lhs[$];
      bit rhs[$];
      int unsigned pivot[$];
      logic [EM_HKEY_W-1:0] nonpivot;
      ilx_em_rows_t base_rows;
      int unsigned rank;
      int unsigned found;
      base_rows = rows_of(base);
      for (int unsigned w = 0; w < EM_WAYS; w++)
      if (way_mask[w])
        for (int unsigned i = 0; i < row_bits; i++) begin
          lhs.push_back(set[w][i] & free);
          rhs.push_back(target[w][i] ^ base_rows[w][i]);
        end
      rank = 0;
      for (int unsigned col = 0; col < EM_HKEY_W; col++) begin
        int r;
        if (!free[col]) continue;
        r = -1;
        for (int unsigned j = rank; j < lhs.size(); j++)
        if (lhs[j][col]) begin
          r = j;
          break;
        end
        if (r < 0) continue;
        begin
          logic [EM_HKEY_W-1:0] lhs_swap;
          bit rhs_swap;
          lhs_swap = lhs[r];
          lhs[r] = lhs[rank];
          lhs[rank] = lhs_swap;
          rhs_swap = rhs[r];
          rhs[r] = rhs[rank];
          rhs[rank] = rhs_swap;
        end
        for (int unsigned j = 0; j < lhs.size(); j++)
        if (j != rank && lhs[j][col]) begin
          lhs[j] ^= lhs[rank];
          rhs[j] ^= rhs[rank];
        end
        pivot.push_back(col);
        rank++;
      end
      for (int unsigned j = rank; j < lhs.size(); j++) if (rhs[j]) return 0;
      nonpivot = free;
      foreach (pivot[j]) nonpivot[pivot[j]] = 1'b0;
      found = 0;
      for (int unsigned attempt = 0; attempt < 20 * count + 20 && found < count; attempt++) begin
        logic [EM_HKEY_W-1:0] x;
        ilx_em_hkey_t key;
        ilx_em_rows_t rows;
        x = rng.bits142() & nonpivot;
        for (int unsigned j = 0; j < rank; j++) x[pivot[j]] = rhs[j] ^ (^(lhs[j] & x));
        key  = base ^ x;
        rows = rows_of(key);
        for (int unsigned w = 0; w < EM_WAYS; w++)
        if (way_mask[w] && rows[w] != target[w])
          $fatal(
              1,
              "em_collider: solved key %h has row %0d in way %0d, wanted %0d",
              key,
              rows[w],
              w,
              target[w]
          );
        if (used.exists(key)) continue;
        used[key] = 1;
        keys.push_back(key);
        found++;
      end
      return found == count;
    endfunction

    // count keys of a kind and table (IPv6 keys have the most freedom) whose rows in the
    // ways of way_mask are rows.
    function bit keys_at(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id, bit vary_table,
                         logic [EM_WAYS-1:0] way_mask, ilx_em_rows_t rows, int unsigned count,
                         ref ilx_em_hkey_t keys[$]);
      ilx_em_hkey_t base;
      logic [EM_HKEY_W-1:0] random_bits;
      random_bits = rng.bits142();
      base = em_hash_key(kind, table_id, random_bits[EM_VALUE_W-1:0]);
      return solve_keys(base, em_free_bits(kind, vary_table), way_mask, rows, count, keys);
    endfunction

    // A closed cluster: count IPv6 keys with the same five rows. Five fill every candidate
    // row of each other; a sixth insert then searches only full rows (TABLE_FULL); a drain of
    // any way finds no path for the member in it (TABLE_FULL, the drain stops there).
    function bit cluster(ilx_em_rows_t rows, int unsigned count, ref ilx_em_hkey_t keys[$]);
      return
          keys_at(EM_KIND_IPV6, EM_TABLE_W'(rng.below(1 << EM_TABLE_W)), 1, '1, rows, count, keys);
    endfunction

    // A displacement path of `moves` moves (1..4), inserted into rows that hold nothing
    // else. chain[0] goes to (0, r0); blockers fill (w, r_w), w = 1..4, with keys of rows R =
    // r0..r4; chain[j] (j >= 1) goes to (j, p_j), and has rows r_w in the other ways but
    // p_{j+1} in way j+1; (moves, p_moves) stays empty. Inserted in the returned order,
    // each key lands in its lowest empty way; then new_key (rows R) finds every candidate
    // full, and the shortest path to an empty row is chain[moves-1] .. chain[0]. The
    // reference search of the exact-match block interface reads 1, 21, 83 and 220 rows for
    // 1..4 moves (so 4 moves need EM_SEARCH 256). rows_used lists every (way, row)
    // involved, so that other keys can be kept off them.
    function bit chain(int unsigned moves, ref ilx_em_hkey_t inserts[$], ref ilx_em_hkey_t new_key,
                       ref em_place_t rows_used[$]);
      ilx_em_rows_t r;
      ilx_em_rows_t target;
      ilx_em_hkey_t found[$];
      logic [EM_ROW_W-1:0] p[EM_WAYS];
      logic [EM_TABLE_W-1:0] table_id;
      if (moves < 1 || moves > EM_WAYS - 1) return 0;
      table_id = EM_TABLE_W'(rng.below(1 << EM_TABLE_W));
      r = random_rows();
      p[0] = r[0];
      for (int unsigned j = 1; j < EM_WAYS; j++)
      do p[j] = EM_ROW_W'(rng.below(num_rows)); while (p[j] == r[j]);
      for (int unsigned j = 0; j < moves; j++) begin
        target = r;
        target[j] = p[j];
        target[j+1] = p[j+1];
        if (!keys_at(EM_KIND_IPV6, table_id, 1, '1, target, 1, found)) return 0;
        if (j == 0) begin
          inserts.push_back(found[0]);
          if (!keys_at(EM_KIND_IPV6, table_id, 1, '1, r, EM_WAYS - 1, found)) return 0;
          for (int unsigned b = 1; b < EM_WAYS; b++) inserts.push_back(found[b]);
        end else inserts.push_back(found[0]);
        found.delete();
      end
      if (!keys_at(EM_KIND_IPV6, table_id, 1, '1, r, 1, found)) return 0;
      new_key = found[0];
      for (int unsigned w = 0; w < EM_WAYS; w++) begin
        em_place_t place;
        place.way = EM_WAY_W'(w);
        place.row = r[w];
        rows_used.push_back(place);
        if (w >= 1 && w <= moves) begin
          place.row = p[w];
          rows_used.push_back(place);
        end
      end
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Synthetic table of the targets: 32K IPv4 hosts, 12K IPv6 hosts, 10K labels (54K keys,
  // 67.5% of 5 x 16K rows), built from a fixed seed. Hosts cluster in subnets of their
  // VRF (the global table holds the largest share, L3VPN customer tables follow a Zipf
  // spread and reuse private addresses); labels come from a segment-routing block, a
  // dynamic range allocated in order and a few scattered values, mostly in label space 0.
  // A smaller build scales the counts by EM_ROWS / 16K.
  // ---------------------------------------------------------------------------
  class em_synth_table;
    localparam logic [63:0] DEFAULT_SEED = 64'h5EED_0E3A_7AB1_E000;
    localparam int unsigned FULL_V4 = 32768;
    localparam int unsigned FULL_V6 = 12288;
    localparam int unsigned FULL_LABELS = 10240;
    localparam int unsigned CUSTOMER_VRFS = 255;

    em_rng rng;
    em_gen_entry_t entries[$];  // insertion order (kinds and tables interleaved)
    bit seen[logic [EM_HKEY_W-1:0]];
    int unsigned count_v4, count_v6, count_labels;
    int unsigned vrfs_used;

    function new(logic [63:0] seed = DEFAULT_SEED);
      rng = new(seed);
    endfunction

    // VRF of customer rank k (1..255), spread over the 12-bit space.
    static function logic [EM_TABLE_W-1:0] customer_vrf(int unsigned rank);
      return EM_TABLE_W'(1 + (rank * 37) % 4095);
    endfunction

    // Hosts per table: share_pct to VRF 0, the rest over `tables` customer VRFs with weight
    // 1 / rank^1.1.
    function void split(int unsigned total, int unsigned share_pct, int unsigned tables,
                        ref int unsigned per_table[$]);
      real weight[$];
      real sum;
      int unsigned rest;
      int unsigned given;
      per_table.delete();
      per_table.push_back(total * share_pct / 100);
      rest = total - per_table[0];
      sum  = 0.0;
      for (int unsigned k = 1; k <= tables; k++) begin
        weight.push_back(1.0 / ($pow(real'(k), 1.1)));
        sum += weight[k-1];
      end
      given = 0;
      for (int unsigned k = 1; k <= tables; k++) begin
        int unsigned n;
        n = (k == tables) ? rest - given : int'($floor(real'(rest) * weight[k-1] / sum));
        per_table.push_back(n);
        given += n;
      end
    endfunction

    function bit add(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id,
                     logic [EM_VALUE_W-1:0] value);
      em_gen_entry_t e;
      ilx_em_hkey_t  hkey;
      e.kind = kind;
      e.table_id = table_id;
      e.value = em_hash_mask_value(kind, value);
      e.next_hop = NH_W'(rng.range(1, (1 << NH_W) - 1));
      e.data = (kind == EM_KIND_LABEL) ? EM_DATA_W'(rng.below(1 << EM_DATA_W)) : '0;
      hkey = em_entry_hkey(e);
      if (seen.exists(hkey)) return 0;
      seen[hkey] = 1;
      entries.push_back(e);
      return 1;
    endfunction

    // n IPv4 hosts of one VRF: runs of hosts in /24 subnets, public-looking ones in the
    // global table, 10/8 and 192.168/16 in customer tables.
    function void ipv4_hosts(logic [EM_TABLE_W-1:0] vrf, int unsigned n);
      int unsigned made;
      made = 0;
      while (made < n) begin
        logic [23:0] subnet;
        int unsigned host;
        int unsigned run;
        if (vrf == 0) subnet = {8'(rng.range(1, 223)), 16'(rng.next64())};
        else if (rng.chance(70)) subnet = {8'd10, 16'(rng.below(256 * (4 + rng.below(60))))};
        else subnet = {16'hC0A8, 8'(rng.below(256))};
        host = rng.range(1, 200);
        run  = rng.range(8, 160);
        for (int unsigned i = 0; i < run && made < n && host < 255; i++) begin
          if (add(EM_KIND_IPV4, vrf, {subnet, 8'(host), 96'h0})) made++;
          host += rng.chance(75) ? 1 : rng.range(2, 6);
        end
      end
    endfunction

    // n IPv6 hosts of one VRF: /64 subnets (documentation space globally, a ULA prefix per
    // customer) with small static interface ids, EUI-64 ids and random ids.
    function void ipv6_hosts(logic [EM_TABLE_W-1:0] vrf, int unsigned n);
      logic [39:0] ula_id;
      int unsigned made;
      ula_id = 40'(rng.next64());
      made   = 0;
      while (made < n) begin
        logic [63:0] prefix;
        int unsigned hosts;
        if (vrf == 0) prefix = {32'h2001_0DB8, 16'(rng.below(4096)), 16'(rng.next64())};
        else prefix = {8'hFD, ula_id, 16'(rng.below(256))};
        hosts = rng.range(4, 64);
        for (int unsigned i = 0; i < hosts && made < n; i++) begin
          logic [63:0] iid;
          int unsigned style;
          style = rng.below(10);
          if (style < 4) iid = 64'(i + 1);
          else if (style < 8)
            iid = {8'(rng.below(256)) | 8'h02, 16'(rng.next64()), 16'hFFFE, 24'(rng.next64())};
          else iid = rng.next64();
          if (add(EM_KIND_IPV6, vrf, {prefix, iid})) made++;
        end
      end
    endfunction

    // n labels of one label space: 20% from the segment-routing block 16000..23999, 75%
    // from the dynamic range allocated upward from 24000 with small gaps, 5% anywhere in
    // 16..2^20-1.
    function void labels(logic [EM_TABLE_W-1:0] space, int unsigned n);
      int unsigned next_dynamic;
      int unsigned made;
      next_dynamic = 24000;
      made = 0;
      while (made < n) begin
        int unsigned label;
        int unsigned pick;
        pick = rng.below(100);
        if (pick < 20) label = rng.range(16000, 23999);
        else if (pick < 95) begin
          label = next_dynamic;
          next_dynamic += rng.chance(90) ? 1 : rng.range(2, 20);
        end else label = rng.range(16, (1 << EM_LABEL_W) - 1);
        if (add(EM_KIND_LABEL, space, {EM_LABEL_W'(label), 108'h0})) made++;
      end
    endfunction

    // Build the table for a build of rows_per_way rows (the target figures at 16K).
    function void build(int unsigned rows_per_way = EM_MAX_ROWS);
      int unsigned split_v4[$], split_v6[$];
      int unsigned n_v4, n_v6, n_labels;
      n_v4 = FULL_V4 * rows_per_way / EM_MAX_ROWS;
      n_v6 = FULL_V6 * rows_per_way / EM_MAX_ROWS;
      n_labels = FULL_LABELS * rows_per_way / EM_MAX_ROWS;
      entries.delete();
      seen.delete();
      split(n_v4, 40, CUSTOMER_VRFS, split_v4);
      split(n_v6, 50, 64, split_v6);
      vrfs_used = 0;
      foreach (split_v4[k]) begin
        if (split_v4[k] != 0) vrfs_used++;
        ipv4_hosts(k == 0 ? '0 : customer_vrf(k), split_v4[k]);
      end
      foreach (split_v6[k]) ipv6_hosts(k == 0 ? '0 : customer_vrf(k), split_v6[k]);
      // label space 0 (per platform) holds 90%, four per-interface spaces the rest
      labels(0, n_labels - 4 * (n_labels / 40));
      for (int unsigned s = 1; s <= 4; s++) labels(EM_TABLE_W'(s), n_labels / 40);
      count_v4 = n_v4;
      count_v6 = n_v6;
      count_labels = n_labels;
      // interleave: a control plane loads several tables at once
      for (int unsigned i = entries.size() - 1; i > 0; i--) begin
        int unsigned   j;
        em_gen_entry_t swap;
        j = rng.below(i + 1);
        swap = entries[i];
        entries[i] = entries[j];
        entries[j] = swap;
      end
    endfunction

    // A random key of kind 0..2, not in the table: for fill-to-full runs.
    function em_gen_entry_t random_entry();
      em_gen_entry_t e;
      ilx_em_kind_e kind;
      logic [EM_VALUE_W-1:0] value;
      do begin
        kind  = ilx_em_kind_e'(rng.below(3));
        value = {rng.next64(), rng.next64()};
      end while (!add(
          kind, EM_TABLE_W'(rng.below(1 << EM_TABLE_W)), value
      ));
      e = entries.pop_back();
      return e;
    endfunction

    // Order-sensitive digest of the table, printed by tests so that a change shows.
    function logic [63:0] digest();
      logic [63:0] d;
      d = 64'hCBF2_9CE4_8422_2325;
      foreach (entries[i]) begin
        logic [EM_HKEY_W-1:0] k;
        k = em_entry_hkey(entries[i]);
        d = (d ^ k[63:0] ^ k[127:64] ^ 64'(k[141:128])) * 64'h0000_0100_0000_01B3;
      end
      return d;
    endfunction
  endclass

endpackage
