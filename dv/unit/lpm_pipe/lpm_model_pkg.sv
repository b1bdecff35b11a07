// Route-table model for the lookup pipe test: route sets, a tree-bitmap layout
// built from the table format, and a linear longest-match reference.
package lpm_model_pkg;
  import ilx_pkg::*;

  localparam int unsigned NUM_BANKS = LEVELS + 2;
  localparam int unsigned BANK_RESULT = LEVELS;
  localparam int unsigned BANK_VRF = LEVELS + 1;

  typedef logic [NODE_DATA_W-1:0] word_t;  // widest table word

  typedef struct {
    logic [PREFIX_W-1:0] prefix;  // MSB-aligned, bits past len zero
    int unsigned         len;
    logic [NH_W-1:0]     nh;
  } route_t;

  typedef struct {
    int unsigned bank;
    int unsigned addr;
    word_t       data;
    bit          write;
    bit          visible;
  } upd_op_t;

  typedef struct {
    bit              hit;
    logic [NH_W-1:0] nh;
    int unsigned     len;
    bit              ecc;
    bit              bad_vrf;
  } expect_t;

  function automatic logic [PREFIX_W-1:0] len_mask(int unsigned len);
    if (len == 0) return '0;
    if (len >= PREFIX_W) return '1;
    return ~({PREFIX_W{1'b1}} >> len);
  endfunction

  function automatic bit prefix_match(logic [PREFIX_W-1:0] a, logic [PREFIX_W-1:0] b,
                                      int unsigned len);
    return ((a ^ b) & len_mask(len)) == '0;
  endfunction

  // Chunk of level L: address bits 6L..6L+5 from the MSB, zero past bit 63.
  function automatic logic [STRIDE-1:0] chunk_at(logic [PREFIX_W-1:0] value, int unsigned level);
    logic [PREFIX_W+STRIDE-1:0] padded;
    padded = {value, {STRIDE{1'b0}}};
    return padded[PREFIX_W+STRIDE-1-STRIDE*level-:STRIDE];
  endfunction

  function automatic int unsigned pow2_ceil(int unsigned n);
    int unsigned p;
    p = 1;
    while (p < n) p = p * 2;
    return p;
  endfunction

  function automatic int unsigned ones64(logic [63:0] value);
    int unsigned count;
    count = 0;
    for (int i = 0; i < 64; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic int unsigned vrf_index(int unsigned vrf, bit af);
    return vrf * 2 + int'(af);
  endfunction

  // ---------------------------------------------------------------------------
  // One (vrf, af) route set and where the layout put it.
  // ---------------------------------------------------------------------------
  class route_set;
    int unsigned id;
    bit af;
    route_t routes[$];
    bit default_valid;
    logic [NH_W-1:0] default_nh;
    bit root_valid;
    int unsigned root_ptr;
    int unsigned route_word[$];  // result word of routes[i]
    int unsigned node_at[LEVELS][logic [PREFIX_W-1:0]];  // node address by path

    function new(int unsigned set_id, bit family);
      id = set_id;
      af = family;
      default_valid = 1'b0;
      default_nh = '0;
      root_valid = 1'b0;
      root_ptr = 0;
    endfunction

    function bit has(logic [PREFIX_W-1:0] prefix, int unsigned len);
      foreach (routes[i]) if (routes[i].len == len && routes[i].prefix == prefix) return 1'b1;
      return 1'b0;
    endfunction

    function void add(logic [PREFIX_W-1:0] prefix, int unsigned len, logic [NH_W-1:0] nh);
      route_t route;
      route.prefix = prefix & len_mask(len);
      route.len = len;
      route.nh = nh;
      if (len == 0 || has(route.prefix, len)) return;
      routes.push_back(route);
    endfunction

    // Longest route matching key with len <= max_len, or -1.
    function int best(logic [PREFIX_W-1:0] key, int unsigned max_len);
      int found;
      int unsigned found_len;
      found = -1;
      found_len = 0;
      foreach (routes[i]) begin
        if (routes[i].len <= max_len && routes[i].len > found_len && prefix_match(
                routes[i].prefix, key, routes[i].len
            )) begin
          found = i;
          found_len = routes[i].len;
        end
      end
      return found;
    endfunction

    function route_set copy(int unsigned set_id);
      route_set other;
      other = new(set_id, af);
      other.routes = routes;
      other.default_valid = default_valid;
      other.default_nh = default_nh;
      other.root_valid = root_valid;
      other.root_ptr = root_ptr;
      other.route_word = route_word;
      foreach (node_at[k]) other.node_at[k] = node_at[k];
      return other;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Table layout (bump allocation of aligned blocks per bank), memory images
  // as performed, and injected ECC faults.
  // ---------------------------------------------------------------------------
  class table_model;
    int unsigned node_depth;
    int unsigned result_depth;
    int unsigned vrf_count;
    int unsigned next_free    [BANK_RESULT+1];
    upd_op_t     build_ops    [            $];
    word_t       image        [    NUM_BANKS][int unsigned];
    // Faults: present = corrupted, value 1 = double-bit (uncorrectable).
    bit          fault        [    NUM_BANKS][int unsigned];
    int unsigned evt_expect   [    NUM_BANKS][int unsigned];

    function new(int unsigned nd, int unsigned rd, int unsigned vc);
      node_depth = nd;
      result_depth = rd;
      vrf_count = vc;
      reset_alloc();
    endfunction

    function void reset_alloc();
      foreach (next_free[b]) next_free[b] = 0;
    endfunction

    function int unsigned alloc(int unsigned bank, int unsigned words);
      int unsigned base;
      int unsigned depth;
      depth = (bank == BANK_RESULT) ? result_depth : node_depth;
      base  = (next_free[bank] + words - 1) / words * words;
      if (base + words > depth) $fatal(1, "layout: bank %0d full (%0d words)", bank, depth);
      next_free[bank] = base + words;
      return base;
    endfunction

    function void emit(int unsigned bank, int unsigned addr, word_t data);
      upd_op_t op;
      op.bank = bank;
      op.addr = addr;
      op.data = data;
      op.write = 1'b1;
      op.visible = 1'b0;
      build_ops.push_back(op);
    endfunction

    // Internal bitmap and a new result array of the node at (level, path),
    // results in bitmap bit order.
    function void layout_results(route_set rs, int unsigned level, logic [PREFIX_W-1:0] path,
                                 ref ilx_node_t node);
      int               bit_route[INT_BM_W];
      int unsigned      count;
      int unsigned      base;
      ilx_result_word_t rword;
      node.int_bitmap  = '0;
      node.result_base = '0;
      foreach (bit_route[b]) bit_route[b] = -1;
      foreach (rs.routes[i]) begin
        int unsigned len;
        int unsigned j;
        len = rs.routes[i].len;
        if (len <= STRIDE * level || len > STRIDE * level + STRIDE) continue;
        if (!prefix_match(rs.routes[i].prefix, path, STRIDE * level)) continue;
        j = len - STRIDE * level;
        bit_route[(1<<j)-2+int'(chunk_at(rs.routes[i].prefix, level)>>(STRIDE-j))] = i;
      end
      count = 0;
      foreach (bit_route[b]) if (bit_route[b] >= 0) count++;
      if (count == 0) return;
      base = alloc(BANK_RESULT, pow2_ceil((count + LANES - 1) / LANES));
      node.result_base = RESULT_PTR_W'(base);
      rword = '0;
      count = 0;
      foreach (bit_route[b]) begin
        if (bit_route[b] < 0) continue;
        node.int_bitmap[b] = 1'b1;
        rword.nh[count%LANES] = rs.routes[bit_route[b]].nh;
        rs.route_word[bit_route[b]] = base + count / LANES;
        count++;
        if (count % LANES == 0) begin
          emit(BANK_RESULT, base + count / LANES - 1, word_t'(rword));
          rword = '0;
        end
      end
      if (count % LANES != 0) emit(BANK_RESULT, base + count / LANES, word_t'(rword));
    endfunction

    function void build_node(route_set rs, int unsigned level, logic [PREFIX_W-1:0] path,
                             int unsigned addr);
      ilx_node_t node;
      logic [63:0] child_set;
      int unsigned base;
      int unsigned child;
      node = '0;
      child_set = '0;
      foreach (rs.routes[i]) begin
        if (rs.routes[i].len > STRIDE * level + STRIDE && prefix_match(
                rs.routes[i].prefix, path, STRIDE * level
            )) begin
          child_set[chunk_at(rs.routes[i].prefix, level)] = 1'b1;
        end
      end
      layout_results(rs, level, path, node);
      // Children in chunk order.
      node.ext_bitmap = child_set;
      if (child_set != '0) begin
        base = alloc(level + 1, pow2_ceil(ones64(child_set)));
        node.child_base = NODE_PTR_W'(base);
        child = 0;
        for (int c = 0; c < 64; c++) begin
          if (!child_set[c]) continue;
          build_node(rs, level + 1, path | (PREFIX_W'(c) << (PREFIX_W - STRIDE - STRIDE * level)),
                     base + child);
          child++;
        end
      end
      rs.node_at[level][path] = addr;
      emit(level, addr, word_t'(node));
    endfunction

    // Node word at (level, path) of rs with its entries re-laid: a new result
    // array in free memory (writes to build_ops), children kept.
    function word_t relayout_node(route_set rs, int unsigned level, logic [PREFIX_W-1:0] path);
      ilx_node_t node;
      node = ilx_node_t'(image[level][rs.node_at[level][path]]);
      layout_results(rs, level, path, node);
      return word_t'(node);
    endfunction

    // Lays out the trie of rs in free memory; the writes go to build_ops.
    function void build(route_set rs);
      rs.route_word.delete();
      foreach (rs.routes[i]) rs.route_word.push_back(0);
      for (int k = 0; k < LEVELS; k++) rs.node_at[k].delete();
      rs.root_valid = rs.routes.size() > 0;
      if (rs.root_valid) begin
        rs.root_ptr = alloc(0, 1);
        build_node(rs, 0, '0, rs.root_ptr);
      end
    endfunction

    function word_t vrf_word(route_set rs);
      ilx_vrf_entry_t entry;
      entry = '0;
      if (rs != null) begin
        entry.default_valid = rs.default_valid;
        entry.default_nh = rs.default_nh;
        entry.root_valid = rs.root_valid;
        entry.root_ptr = NODE_PTR_W'(rs.root_ptr);
      end
      return word_t'(entry);
    endfunction

    function bit faulty(int unsigned bank, int unsigned addr, output bit uncorr);
      uncorr = 1'b0;
      if (!fault[bank].exists(addr)) return 1'b0;
      uncorr = fault[bank][addr];
      return 1'b1;
    endfunction

    function void count_read(int unsigned bank, int unsigned addr);
      if (!fault[bank].exists(addr)) return;
      if (evt_expect[bank].exists(addr)) evt_expect[bank][addr]++;
      else evt_expect[bank][addr] = 1;
    endfunction

    // Expected lookup for a key that read VRF entry of rs (null: empty entry).
    function expect_t lookup(route_set rs, bit vrf_ok, int unsigned vidx, logic [PREFIX_W-1:0] key);
      expect_t     result;
      bit          uncorr;
      int unsigned cut;
      int unsigned max_level;
      int          found;
      result = '{hit: 1'b0, nh: '0, len: 0, ecc: 1'b0, bad_vrf: 1'b0};
      if (!vrf_ok) begin
        result.bad_vrf = 1'b1;
        return result;
      end
      count_read(BANK_VRF, vidx);
      if (faulty(BANK_VRF, vidx, uncorr) && uncorr) begin
        result.ecc = 1'b1;
        return result;
      end
      if (rs == null) return result;
      cut = PREFIX_W;
      max_level = rs.af ? LEVELS - 1 : V4_LEVELS - 1;
      if (rs.root_valid) begin
        for (int unsigned k = 0; k <= max_level; k++) begin
          logic [PREFIX_W-1:0] path;
          int unsigned addr;
          path = key & len_mask(STRIDE * k);
          if (!rs.node_at[k].exists(path)) break;
          addr = rs.node_at[k][path];
          count_read(k, addr);
          if (faulty(k, addr, uncorr) && uncorr) begin
            cut = STRIDE * k;
            result.ecc = 1'b1;
            break;
          end
        end
      end
      found = rs.best(key, cut);
      if (found >= 0) begin
        count_read(BANK_RESULT, rs.route_word[found]);
        result.len = rs.routes[found].len;
        if (faulty(BANK_RESULT, rs.route_word[found], uncorr) && uncorr) begin
          result.ecc = 1'b1;
        end else begin
          result.hit = 1'b1;
          result.nh  = rs.routes[found].nh;
        end
      end else if (rs.default_valid) begin
        result.hit = 1'b1;
        result.nh  = rs.default_nh;
      end
      return result;
    endfunction

    // Expected probe returns from the images, in order; offsets from the slot
    // cycle go to cycles[].
    function void probe(bit vrf_ok, int unsigned vidx, bit af, logic [PREFIX_W-1:0] prefix,
                        int unsigned last_level, ref ilx_probe_rsp_t rsps[$],
                        ref int unsigned cycles[$]);
      ilx_probe_rsp_t              rsp;
      ilx_vrf_entry_t              entry;
      ilx_node_t                   node;
      bit                          uncorr;
      bit                          more;
      int unsigned                 addr;
      logic           [STRIDE-1:0] c;
      rsps.delete();
      cycles.delete();
      rsp = '0;
      rsp.valid = 1'b1;
      rsp.is_vrf = 1'b1;
      if (vrf_ok) begin
        count_read(BANK_VRF, vidx);
        entry = image[BANK_VRF].exists(vidx) ? ilx_vrf_entry_t'(image[BANK_VRF][vidx]) : '0;
        rsp.vrf_entry = entry;
        if (faulty(BANK_VRF, vidx, uncorr)) begin
          rsp.ecc_corr   = !uncorr;
          rsp.ecc_uncorr = uncorr;
        end
        more = !rsp.ecc_uncorr && entry.root_valid;
      end else begin
        more = 1'b0;
      end
      rsp.last = !more;
      rsps.push_back(rsp);
      cycles.push_back(VRF_STAGE_CYCLES);
      addr = entry.root_ptr;
      for (int unsigned k = 0; more && k < LEVELS; k++) begin
        count_read(k, addr);
        node = image[k].exists(addr) ? ilx_node_t'(image[k][addr]) : '0;
        rsp = '0;
        rsp.valid = 1'b1;
        rsp.level = LEVEL_W'(k);
        rsp.addr = NODE_PTR_W'(addr);
        rsp.node = node;
        if (faulty(k, addr, uncorr)) begin
          rsp.ecc_corr   = !uncorr;
          rsp.ecc_uncorr = uncorr;
        end
        c = chunk_at(prefix, k);
        more = !rsp.ecc_uncorr && node.ext_bitmap[c] && k < LEVELS - 1 &&
            (af || k < V4_LEVELS - 1) && k < last_level;
        rsp.last = !more;
        rsps.push_back(rsp);
        cycles.push_back(VRF_STAGE_CYCLES + 2 + NODE_STAGE_CYCLES * k);
        addr = node.child_base | ones64(node.ext_bitmap & ((64'd1 << c) - 64'd1));
      end
    endfunction
  endclass

endpackage
