// Unit test of ilx_acl_pipe: trees and rules written through the write ports,
// random keys checked against a linear priority scan, root replacement under
// traffic, ECC faults in cut and rule words, result alignment at PIPE_LAT.
module tb_acl_pipe;
  import ilx_pkg::*;

  parameter int unsigned RULES_PER_BUCKET = 8;
  parameter int unsigned KEYS_PER_PHASE = 6000;
  localparam int unsigned CUT_DEPTH = 1024;
  localparam int unsigned RULE_ROWS = 512;
  localparam int unsigned ACL_TABLES = 16;
  localparam int unsigned CUT_CHECK_W = secded_check_w(CUT_DATA_W);
  localparam int unsigned RULE_CHECK_W = secded_check_w(RULE_DATA_W);

  `include "acl_tree_model.svh"

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ilx_slot_t         slot;
  ilx_acl_res_t      res;
  ilx_cut_upd_req_t  cut_req [      CUT_LEVELS];
  logic              cut_ack [      CUT_LEVELS];
  ilx_rule_upd_req_t rule_req[RULES_PER_BUCKET];
  logic              rule_ack[RULES_PER_BUCKET];
  ilx_root_wr_t      root_wr;
  ilx_ecc_evt_t      ecc     [     NUM_ACL_ECC];

  ilx_acl_pipe #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS),
      .ACL_TABLES      (ACL_TABLES)
  ) u_dut (
      .clk                  (clk),
      .rst_ni               (rst_n),
      .key_pipe_slot_i      (slot),
      .acl_top_res_o        (res),
      .commit_acl_cut_req_i (cut_req),
      .acl_commit_cut_ack_o (cut_ack),
      .commit_acl_rule_req_i(rule_req),
      .acl_commit_rule_ack_o(rule_ack),
      .commit_acl_root_wr_i (root_wr),
      .acl_regs_ecc_o       (ecc)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  task automatic finish_test(input string name);
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // Words as written (acked), per bank, and the writes still queued.
  ilx_cut_node_t             cut_mem         [      CUT_LEVELS] [CUT_DEPTH];
  ilx_rule_t                 rule_mem        [RULES_PER_BUCKET] [RULE_ROWS];
  ilx_cut_upd_req_t          cut_wq          [      CUT_LEVELS] [        $];
  ilx_rule_upd_req_t         rule_wq         [RULES_PER_BUCKET] [        $];
  int                        cut_next        [      CUT_LEVELS];
  int                        bucket_next = 0;

  // Bit errors present in the RAMs: key {ram_id, addr} -> flipped bits.
  logic              [511:0] fault_mask      [int];
  // ECC events expected and seen: key {uncorr, ram_id, addr}.
  int                        evt_expected    [int];
  int                        evt_seen        [int];

  function automatic int ram_key(input int ram_id, input int addr);
    return (ram_id << 20) | addr;
  endfunction

  function automatic int fault_count(input int ram_id, input int addr);
    return fault_mask.exists(ram_key(ram_id, addr)) ?
        $countones(fault_mask[ram_key(ram_id, addr)]) : 0;
  endfunction

  function automatic int evt_key(input bit uncorr, input int ram_id, input int addr);
    return (int'(uncorr) << 28) | (ram_id << 20) | addr;
  endfunction

  // Live version of each table; a version is replaced at its root write.
  acl_table live[ACL_TABLES];

  // Expected results in slot order: cycle the result must appear, and value.
  typedef struct {
    int unsigned  due;
    ilx_acl_res_t res;
  } expect_t;
  expect_t pending[$];
  int unsigned keys_checked = 0;
  int unsigned hits_seen = 0;
  int unsigned ecc_results = 0;
  int unsigned level5_buckets = 0;  // keys whose bucket a level-5 cut named

  // ---------------------------------------------------------------------------
  // Tree compiler
  // ---------------------------------------------------------------------------
  function automatic int alloc_cut(input int level, input int rows);
    int base;
    base = (cut_next[level] + rows - 1) / rows * rows;  // aligned to its size
    if (base + rows > int'(CUT_DEPTH)) return -1;
    cut_next[level] = base + rows;
    return base;
  endfunction

  // Random trees leave `bucket_reserve` rows for what is compiled after them.
  int bucket_reserve = 0;
  function automatic int alloc_bucket();
    if (bucket_next >= int'(RULE_ROWS) - bucket_reserve) return -1;
    return bucket_next++;
  endfunction

  // An aligned block of bucket rows, named by a level-5 cut.
  function automatic int alloc_bucket_block(input int rows);
    int base;
    base = (bucket_next + rows - 1) / rows * rows;
    if (base + rows > int'(RULE_ROWS) - bucket_reserve) return -1;
    bucket_next = base + rows;
    return base;
  endfunction

  function automatic void queue_cut(input int level, input int row, input ilx_cut_node_t node);
    ilx_cut_upd_req_t req;
    req.valid = 1'b1;
    req.addr  = CUT_PTR_W'(row);
    req.data  = node;
    cut_wq[level].push_back(req);
  endfunction

  function automatic void queue_rule(input int bank, input int row, input ilx_rule_t rule);
    ilx_rule_upd_req_t req;
    req.valid = 1'b1;
    req.addr  = RULE_ROW_W'(row);
    req.data  = rule;
    rule_wq[bank].push_back(req);
  endfunction

  // Pick nbits of a field still free in the region; -1 if none.
  function automatic int pick_lsb(input acl_region region, input int field, input int nbits);
    int width;
    int tries;
    int lsb;
    width = field_width(field);
    if (field_top_down(field)) begin
      lsb = width - region.top_fixed(field) - nbits;
      return (lsb >= 0) ? lsb : -1;
    end
    for (tries = 0; tries < 8; tries++) begin
      lsb = $urandom_range(width - nbits, 0);
      if ((region.mask[field] & (low_ones(nbits) << lsb)) == 0) return lsb;
    end
    return -1;
  endfunction

  // Build the node for `region` at `level`; returns the word its parent (or
  // the root) stores. Child arrays are allocated and queued for writing.
  function automatic ilx_cut_node_t build_node(input acl_table tbl, input int level,
                                               input acl_region region, input bit deep);
    ilx_cut_node_t node;
    int choice;
    int field_a;
    int field_b;
    int nbits_a;
    int nbits_b;
    int lsb_a;
    int lsb_b;
    int base;
    int row;
    node = ilx_cut_node_t'({$urandom, $urandom});  // unused fields hold junk
    choice = $urandom_range(99, 0);
    // cut fields: one or two, up to 6 bits in all
    field_a = $urandom_range(NUM_FIELDS - 1, 0);
    nbits_a = (level == 0) ? $urandom_range(3, 2) : $urandom_range(2, 1);
    lsb_a = pick_lsb(region, field_a, nbits_a);
    field_b = (field_a + $urandom_range(NUM_FIELDS - 1, 1)) % NUM_FIELDS;
    nbits_b = $urandom_range(1, 0);
    lsb_b = (nbits_b > 0) ? pick_lsb(region, field_b, nbits_b) : $urandom_range(127, 0);
    if (lsb_b < 0) nbits_b = 0;
    if (level == int'(CUT_LEVELS) - 1) begin
      // last level: cuts that name a small block of buckets, leaves, empties
      nbits_b = 0;
      if (deep || choice < 35) begin
        base = (lsb_a >= 0) ? alloc_bucket_block(1 << (nbits_a + nbits_b)) : -1;
        if (base >= 0) begin
          node.kind = ACL_KIND_CUT;
          node.field_a = ilx_acl_field_e'(field_a);
          node.lsb_a = 7'(lsb_a);
          node.nbits_a = 3'(nbits_a);
          node.field_b = ilx_acl_field_e'(field_b);
          node.lsb_b = 7'(lsb_b);
          node.nbits_b = 3'(nbits_b);
          node.child_base = CUT_PTR_W'(base);
          for (int i = 0; i < (1 << (nbits_a + nbits_b)); i++) begin
            acl_region child = region.copy();
            child.fix(field_a, lsb_a, nbits_a, i >> nbits_b);
            if (nbits_b > 0) child.fix(field_b, lsb_b, nbits_b, i & ((1 << nbits_b) - 1));
            tbl.leaf_region.push_back(child);
            tbl.leaf_row.push_back(base + i);
            tbl.leaf_fill.push_back(0);
          end
          return node;
        end
      end
      if (choice < 85) begin
        row = alloc_bucket();
        if (row >= 0) begin
          node.kind = ACL_KIND_LEAF;
          node.child_base = CUT_PTR_W'(row);
          tbl.leaf_region.push_back(region);
          tbl.leaf_row.push_back(row);
          tbl.leaf_fill.push_back(0);
          return node;
        end
      end
      node.kind = ACL_KIND_EMPTY;
      tbl.empty_region.push_back(region);
      return node;
    end
    if (deep || level == 0 || choice < 45 - 5 * level) begin
      base = (lsb_a >= 0) ? alloc_cut(level + 1, 1 << (nbits_a + nbits_b)) : -1;
      if (base >= 0) begin
        node.kind = ACL_KIND_CUT;
        node.field_a = ilx_acl_field_e'(field_a);
        node.lsb_a = 7'(lsb_a);
        node.nbits_a = 3'(nbits_a);
        node.field_b = ilx_acl_field_e'(field_b);
        node.lsb_b = 7'(lsb_b);
        node.nbits_b = 3'(nbits_b);
        node.child_base = CUT_PTR_W'(base);
        for (int i = 0; i < (1 << (nbits_a + nbits_b)); i++) begin
          acl_region child = region.copy();
          child.fix(field_a, lsb_a, nbits_a, i >> nbits_b);
          if (nbits_b > 0) child.fix(field_b, lsb_b, nbits_b, i & ((1 << nbits_b) - 1));
          queue_cut(level + 1, base + i, build_node(tbl, level + 1, child, deep && i == 0));
          tbl.cut_rows[level+1].push_back(base + i);
        end
        return node;
      end
    end
    if (choice < 85) begin
      row = alloc_bucket();
      if (row >= 0) begin
        node.kind = ACL_KIND_LEAF;
        node.child_base = CUT_PTR_W'(row);
        tbl.leaf_region.push_back(region);
        tbl.leaf_row.push_back(row);
        tbl.leaf_fill.push_back(0);
        return node;
      end
    end
    node.kind = ACL_KIND_EMPTY;
    tbl.empty_region.push_back(region);
    return node;
  endfunction

  // A rule, mostly shaped to sit inside one leaf so that buckets fit.
  function automatic ilx_rule_t random_rule(input acl_table tbl);
    ilx_rule_t rule;
    acl_region region;
    int k;
    logic [127:0] lo;
    logic [127:0] span;
    rule = ilx_rule_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    rule.valid = 1'b1;
    rule.af_care = ($urandom_range(3, 0) == 0);
    rule.prio = PRIO_W'($urandom_range(40, 0));  // frequent ties
    region = new();
    if (tbl.leaf_region.size() > 0 && $urandom_range(9, 0) < 8) begin
      region = tbl.leaf_region[$urandom_range(tbl.leaf_region.size()-1, 0)];
    end
    // prefixes: cover the region's fixed top bits, plus a few more
    k = region.top_fixed(F_SRC);
    k = (k > 0 || $urandom_range(1, 0)) ? k + $urandom_range(6, 0) : 0;
    rule.src_len = 7'((k > 64) ? 64 : k);
    rule.src_prefix = (rule.src_prefix & ~64'(region.mask[F_SRC])) | 64'(region.val[F_SRC]);
    k = region.top_fixed(F_DST);
    k = (k > 0 || $urandom_range(1, 0)) ? k + $urandom_range(8, 0) : 0;
    rule.dst_len = 8'((k > 128) ? 128 : k);
    rule.dst_prefix = (rule.dst_prefix & ~region.mask[F_DST]) | region.val[F_DST];
    // ranges inside the region's interval
    lo = region.val[F_SPORT];
    span = low_ones(16) & ~region.mask[F_SPORT];
    rule.sport_lo = 16'(lo) + 16'($urandom_range(int'(span) / 2, 0));
    rule.sport_hi = ($urandom_range(2, 0) == 0) ? 16'(lo | span) :
        rule.sport_lo + 16'($urandom_range((int'(lo | span) - int'(rule.sport_lo)), 0));
    lo = region.val[F_DPORT];
    span = low_ones(16) & ~region.mask[F_DPORT];
    rule.dport_lo = 16'(lo) + 16'($urandom_range(int'(span) / 2, 0));
    rule.dport_hi = ($urandom_range(2, 0) == 0) ? 16'(lo | span) :
        rule.dport_lo + 16'($urandom_range((int'(lo | span) - int'(rule.dport_lo)), 0));
    // masked fields: agree with the region where it is fixed
    rule.proto = (rule.proto & ~8'(region.mask[F_PROTO])) | 8'(region.val[F_PROTO]);
    rule.dscp = (rule.dscp & ~6'(region.mask[F_DSCP])) | 6'(region.val[F_DSCP]);
    rule.tcp_flags = (rule.tcp_flags & ~8'(region.mask[F_FLAGS])) | 8'(region.val[F_FLAGS]);
    if ($urandom_range(1, 0)) rule.proto_mask = 8'(region.mask[F_PROTO]);
    if ($urandom_range(1, 0)) rule.dscp_mask = 6'(region.mask[F_DSCP]);
    if ($urandom_range(1, 0)) rule.tcp_flags_mask = 8'(region.mask[F_FLAGS]);
    return rule;
  endfunction

  // Write every bucket: the table's rules that can reach the leaf, in list
  // order from bank 0; the other banks hold invalid rules with junk fields.
  function automatic void queue_buckets(input acl_table tbl);
    foreach (tbl.leaf_region[i]) begin
      int bank = 0;
      foreach (tbl.rules[r]) begin
        if (tbl.leaf_region[i].meets(tbl.rules[r])) begin
          queue_rule(bank, tbl.leaf_row[i], tbl.rules[r]);
          bank++;
        end
      end
      for (; bank < int'(RULES_PER_BUCKET); bank++) begin
        ilx_rule_t junk = ilx_rule_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
        junk.valid = 1'b0;
        queue_rule(bank, tbl.leaf_row[i], junk);
      end
    end
  endfunction

  // A cut-rooted table: root node in bank 0, tree below, rules placed.
  function automatic acl_table compile_cut_table(input int id, input int rule_tries);
    acl_table tbl = new(id);
    acl_region top = new();
    int row;
    row = alloc_cut(0, 1);
    queue_cut(0, row, build_node(tbl, 0, top, 1'b1));
    tbl.cut_rows[0].push_back(row);
    for (int i = 0; i < rule_tries; i++) void'(tbl.place(random_rule(tbl), RULES_PER_BUCKET));
    queue_buckets(tbl);
    tbl.root.valid = 1'b1;
    tbl.root.kind = ACL_KIND_CUT;
    tbl.root.row = CUT_PTR_W'(row);
    tbl.root.default_action = ACTION_W'($urandom);
    return tbl;
  endfunction

  // A leaf-rooted table: one bucket; `tie` puts equal-priority rules that
  // match the same keys in several banks.
  function automatic acl_table compile_leaf_table(input int id, input bit tie);
    acl_table tbl = new(id);
    acl_region top = new();
    int row;
    ilx_rule_t rule;
    row = alloc_bucket();
    tbl.leaf_region.push_back(top);
    tbl.leaf_row.push_back(row);
    tbl.leaf_fill.push_back(0);
    for (int i = 0; i < 4 * int'(RULES_PER_BUCKET); i++) begin
      rule = random_rule(tbl);
      if (tie) begin
        rule.prio = 12'd7;
        rule.src_len = '0;
        rule.dst_len = 8'($urandom_range(2, 0));
      end
      void'(tbl.place(rule, RULES_PER_BUCKET));
    end
    queue_buckets(tbl);
    tbl.root.valid = 1'b1;
    tbl.root.kind = ACL_KIND_LEAF;
    tbl.root.row = CUT_PTR_W'(row);
    tbl.root.default_action = ACTION_W'($urandom);
    return tbl;
  endfunction

  // Destination with n leading ones, then a zero, then random bits.
  function automatic logic [127:0] ones_dst(input int n);
    logic [127:0] dst;
    dst = {$urandom, $urandom, $urandom, $urandom};
    dst = (dst & ~top_mask(n + 1, 128)) | top_mask(n, 128);
    return dst;
  endfunction

  // Leading ones of a 6-bit dst chunk, from its most significant bit.
  function automatic int chunk_ones(input int chunk);
    int n = 0;
    for (int i = 5; i >= 0; i--) begin
      if (!chunk[i]) break;
      n++;
    end
    return n;
  endfunction

  // Bucket `row` holding `rules` from bank 0, invalid rules in the rest.
  function automatic void queue_bucket(input int row, input ilx_rule_t rules[$]);
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
      ilx_rule_t rule;
      rule = ilx_rule_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      rule.valid = 1'b0;
      if (b < rules.size()) rule = rules[b];
      queue_rule(b, row, rule);
    end
  endfunction

  // Leading-ones example: 40 IPv6 rules, rule i matches destinations that
  // start with i ones then a zero, all else wild. Six levels cut dst bits
  // 0..35 (MSB first), 6 per level; the all-ones child goes on, every other
  // child is a leaf of one rule; the level-5 cut names 64 buckets directly,
  // the last holding rules 36..39.
  function automatic acl_table compile_ones_table(input int id);
    acl_table tbl = new(id);
    ilx_cut_node_t node;
    ilx_rule_t one[$];
    int rule_bucket[30];
    int row;
    int base;
    for (int i = 0; i < 40; i++) begin
      ilx_rule_t rule;
      rule = '0;
      rule.valid = 1'b1;
      rule.af = 1'b1;
      rule.af_care = 1'b1;
      rule.dst_prefix = top_mask(i, 128);
      rule.dst_len = 8'(i + 1);
      rule.sport_hi = 16'hFFFF;
      rule.dport_hi = 16'hFFFF;
      rule.prio = PRIO_W'($urandom_range(4095, 0));
      rule.action = ACTION_W'($urandom);
      rule.rule_num = RULE_NUM_W'(i);
      tbl.rules.push_back(rule);
    end
    for (int i = 0; i < 30; i++) begin
      rule_bucket[i] = alloc_bucket();
      one = '{tbl.rules[i]};
      queue_bucket(rule_bucket[i], one);
    end
    row = alloc_cut(0, 1);
    tbl.root.valid = 1'b1;
    tbl.root.kind = ACL_KIND_CUT;
    tbl.root.row = CUT_PTR_W'(row);
    tbl.root.default_action = ACTION_W'($urandom);
    for (int level = 0; level < int'(CUT_LEVELS); level++) begin
      bit last = (level == int'(CUT_LEVELS) - 1);
      base = last ? alloc_bucket_block(64) : alloc_cut(level + 1, 64);
      node = '0;
      node.kind = ACL_KIND_CUT;
      node.field_a = ACL_FIELD_DST;
      node.lsb_a = 7'(122 - 6 * level);
      node.nbits_a = 3'd6;
      node.field_b = ilx_acl_field_e'($urandom_range(6, 0));  // unused: nbits_b 0
      node.lsb_b = 7'($urandom_range(127, 0));
      node.child_base = CUT_PTR_W'(base);
      queue_cut(level, row, node);
      tbl.cut_rows[level].push_back(row);
      for (int c = 0; c < 63; c++) begin
        int rule_index = 6 * level + chunk_ones(c);
        if (last) begin
          one = '{tbl.rules[rule_index]};
          queue_bucket(base + c, one);
        end else begin
          node = '0;
          node.kind = ACL_KIND_LEAF;
          node.child_base = CUT_PTR_W'(rule_bucket[rule_index]);
          queue_cut(level + 1, base + c, node);
          tbl.cut_rows[level+1].push_back(base + c);
        end
      end
      if (last) queue_bucket(base + 63, tbl.rules[36:39]);
      row = base + 63;
    end
    tbl.ones_keys = 1'b1;
    return tbl;
  endfunction

  function automatic acl_table empty_table(input int id, input bit valid);
    acl_table tbl = new(id);
    tbl.root = ilx_acl_root_t'($urandom);
    tbl.root.valid = valid;
    tbl.root.kind = ACL_KIND_EMPTY;
    return tbl;
  endfunction

  // ---------------------------------------------------------------------------
  // Tree walk over the written words: which words a key reads, and the answer
  // the tree gives. Faults are those present when the key is issued.
  // ---------------------------------------------------------------------------
  typedef enum {
    OUT_BAD,
    OUT_MISS,
    OUT_ECC,
    OUT_BUCKET
  } walk_out_e;

  function automatic logic [6:0] cut_bits(input ilx_key_t key, input ilx_acl_field_e field,
                                          input logic [6:0] lsb, input logic [2:0] nbits);
    logic [127:0] value;
    value = (int'(field) < NUM_FIELDS) ? key_field(key, int'(field)) : '0;
    return 7'((value >> lsb) & low_ones(int'(nbits)));
  endfunction

  function automatic ilx_acl_res_t expected_result(input int table_id, input ilx_key_t key);
    ilx_acl_res_t res;
    acl_table tbl;
    walk_out_e out;
    int row;
    int bucket;
    int best;
    ilx_cut_node_t node;
    ilx_rule_t rule;
    scan_result_t scan;
    logic [CUT_PTR_W-1:0] index;
    res = '0;
    res.valid = 1'b1;
    if (table_id >= int'(ACL_TABLES) || !live[table_id].root.valid) begin
      res.bad_acl_table = 1'b1;
      return res;
    end
    tbl = live[table_id];
    res.action = tbl.root.default_action;
    out = OUT_MISS;
    bucket = 0;
    case (tbl.root.kind)
      ACL_KIND_LEAF: begin
        out = OUT_BUCKET;
        bucket = int'(tbl.root.row[RULE_ROW_W-1:0]);
      end
      ACL_KIND_CUT: begin
        row = int'(tbl.root.row);
        for (int level = 0; level < int'(CUT_LEVELS); level++) begin
          int bits = fault_count(RAM_ID_CUT0 + level, row);
          if (bits > 0) evt_expected[evt_key(bits>1, RAM_ID_CUT0+level, row)]++;
          if (bits > 1) begin
            out = OUT_ECC;
            break;
          end
          node = cut_mem[level][row];
          if (node.kind == ACL_KIND_LEAF) begin
            out = OUT_BUCKET;
            bucket = int'(node.child_base[RULE_ROW_W-1:0]);
            break;
          end
          if (node.kind != ACL_KIND_CUT) break;  // miss
          index = (CUT_PTR_W'(cut_bits(key, node.field_a, node.lsb_a, node.nbits_a)) << node.nbits_b
              ) | CUT_PTR_W'(cut_bits(key, node.field_b, node.lsb_b, node.nbits_b));
          if (level == int'(CUT_LEVELS) - 1) begin
            // a level-5 cut names its bucket: child_base | {bits_a, bits_b}
            out = OUT_BUCKET;
            bucket = int'(node.child_base[RULE_ROW_W-1:0] | index[RULE_ROW_W-1:0]);
            level5_buckets++;
            break;
          end
          row = int'(node.child_base | index);
        end
      end
      default: ;
    endcase
    if (out == OUT_BUCKET) begin
      best = -1;
      for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
        int bits = fault_count(RAM_ID_RULE0 + b, bucket);
        if (bits > 0) evt_expected[evt_key(bits>1, RAM_ID_RULE0+b, bucket)]++;
        if (bits > 1) out = OUT_ECC;
        rule = rule_mem[b][bucket];
        if (rule_matches(rule, key) && (best < 0 || rule.prio < rule_mem[best][bucket].prio))
          best = b;
      end
      if (out == OUT_BUCKET) begin
        // the linear scan of the whole rule list decides; the bucket must agree
        scan = linear_scan(tbl, key);
        check(
            scan.hit == (best >= 0) &&
              (best < 0 || scan.rule_num == rule_mem[best][bucket].rule_num),
            $sformatf("tree and rule list disagree (table %0d bucket %0d)", table_id, bucket));
        res.hit = scan.hit;
        res.action = scan.action;
        res.rule_num = scan.rule_num;
      end
    end else if (out == OUT_MISS) begin
      scan = linear_scan(tbl, key);
      check(!scan.hit, $sformatf("rule list matches a key the tree misses (table %0d)", table_id));
    end
    if (out == OUT_ECC) res.acl_ecc = 1'b1;
    return res;
  endfunction

  // A key, usually inside some rule of the table so that hits are common.
  function automatic ilx_key_t random_key(input int table_id);
    ilx_key_t  key;
    ilx_rule_t rule;
    acl_table  tbl;
    key = ilx_key_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    key.acl_table = ACL_TABLE_W'(table_id);
    if ($urandom_range(1, 0)) begin
      key.sport = 16'($urandom_range(1100, 0));
      key.dport = 16'($urandom_range(1100, 0));
    end
    if (table_id < int'(ACL_TABLES)) begin
      tbl = live[table_id];
      if (tbl.rules.size() > 0 && $urandom_range(9, 0) < 7) begin
        rule = tbl.rules[$urandom_range(tbl.rules.size()-1, 0)];
        if (rule.af_care) key.af = rule.af;
        key.src = (key.src & ~64'(top_mask(int'(rule.src_len), 64))) |
            (rule.src_prefix & 64'(top_mask(int'(rule.src_len), 64)));
        key.dst = (key.dst & ~top_mask(int'(rule.dst_len), 128)) |
            (rule.dst_prefix & top_mask(int'(rule.dst_len), 128));
        if (rule.sport_lo <= rule.sport_hi)
          key.sport = 16'($urandom_range(int'(rule.sport_hi), int'(rule.sport_lo)));
        if (rule.dport_lo <= rule.dport_hi)
          key.dport = 16'($urandom_range(int'(rule.dport_hi), int'(rule.dport_lo)));
        key.proto = (key.proto & ~rule.proto_mask) | (rule.proto & rule.proto_mask);
        key.dscp = (key.dscp & ~rule.dscp_mask) | (rule.dscp & rule.dscp_mask);
        key.tcp_flags = (key.tcp_flags & ~rule.tcp_flags_mask) |
                        (rule.tcp_flags & rule.tcp_flags_mask);
      end
    end
    if (table_id < int'(ACL_TABLES) && live[table_id].ones_keys && $urandom_range(2, 0) == 0) begin
      key.af  = ($urandom_range(7, 0) != 0);
      key.dst = ones_dst($urandom_range(48, 0));
    end
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle engine: one slot per cycle, write ports served like ilx_commit does
  // (request held until ack), results checked at PIPE_LAT.
  // ---------------------------------------------------------------------------
  int key_tables[$];  // tables keys are drawn from
  int key_percent = 80;
  int probe_percent = 5;
  int unsigned keys_to_send = 0;
  // Keys per lookup phase; +keys_per_phase=N shortens the run (the mutants' quick form)
  // on the same compiled model as the full test.
  int unsigned keys_per_phase = KEYS_PER_PHASE;
  initial void'($value$plusargs("keys_per_phase=%d", keys_per_phase));
  ilx_root_wr_t root_wr_next;
  acl_table root_wr_table;
  bit root_wr_pending = 0;

  // Bit flips go through the macro models' fault package; they are made
  // only while no key is in flight.
  function automatic string bank_path(input bit is_rule, input int index);
    ilx_sram_fault_pkg::path_list_t hits;
    string suffix;
    suffix = is_rule ? $sformatf("u_bucket.g_bank[%0d].u_bank", index) :
        $sformatf("g_cut[%0d].u_stage.u_bank", index);
    hits = ilx_sram_fault_pkg::find_ram(suffix);
    check(hits.size() == 1, $sformatf("%0d RAMs named %s", hits.size(), suffix));
    return (hits.size() > 0) ? hits[0] : "";
  endfunction

  task automatic flip_bit(input bit is_rule, input int index, input int addr, input int bit_index);
    int ram_id;
    ilx_sram_fault_pkg::flip(bank_path(is_rule, index), addr, bit_index);
    @(negedge clk);
    step_cycle();
    ram_id = is_rule ? RAM_ID_RULE0 + index : RAM_ID_CUT0 + index;
    if (!fault_mask.exists(ram_key(ram_id, addr))) fault_mask[ram_key(ram_id, addr)] = '0;
    fault_mask[ram_key(ram_id, addr)][bit_index] ^= 1'b1;
  endtask

  function automatic bit writes_pending();
    for (int l = 0; l < int'(CUT_LEVELS); l++) if (cut_wq[l].size() > 0) return 1;
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) if (rule_wq[b].size() > 0) return 1;
    return 0;
  endfunction

  // Outputs of the cycle that just ended, seen at the falling edge.
  function automatic void monitor();
    for (int i = 0; i < int'(NUM_ACL_ECC); i++) begin
      if (ecc[i].valid) begin
        evt_seen[evt_key(ecc[i].uncorr, int'(ecc[i].ram_id), int'(ecc[i].addr))]++;
        check(i < int'(CUT_LEVELS) + int'(RULES_PER_BUCKET), "event on an unused ECC port");
        check(
            int'(ecc[i].ram_id) == (i < int'(CUT_LEVELS) ? int'(RAM_ID_CUT0) + i :
                                     int'(RAM_ID_RULE0) + i - int'(CUT_LEVELS)),
            $sformatf("ECC port %0d carries RAM id %0d", i, ecc[i].ram_id));
      end
    end
    // result of the slot issued PIPE_LAT cycles ago
    if (pending.size() > 0 && pending[0].due == cycle) begin
      expect_t exp = pending.pop_front();
      check(res.valid, $sformatf("no result at PIPE_LAT (cycle %0d)", cycle));
      check(res == exp.res, $sformatf("result %p, expected %p (cycle %0d)", res, exp.res, cycle));
      keys_checked++;
      if (res.hit) hits_seen++;
      if (res.acl_ecc) ecc_results++;
    end else begin
      check(!res.valid, $sformatf("result without a key (cycle %0d)", cycle));
    end
  endfunction

  // Drive one cycle's inputs; called at the falling edge by the phase tasks.
  task automatic drive_cycle();
    int pick;
    ilx_key_t key;
    expect_t exp;
    cycle++;
    monitor();
    // root write first: a key issued in this cycle already sees the new root
    root_wr = '0;
    if (root_wr_pending) begin
      root_wr = root_wr_next;
      live[root_wr_next.table_id] = root_wr_table;
      root_wr_pending = 0;
    end
    slot = ilx_slot_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    pick = $urandom_range(99, 0);
    if (keys_to_send > 0 && pick < key_percent && key_tables.size() > 0) begin
      int table_id = key_tables[$urandom_range(key_tables.size()-1, 0)];
      key = random_key(table_id);
      slot.kind = SLOT_KEY;
      slot.key = key;
      exp.due = cycle + PIPE_LAT;
      exp.res = expected_result(table_id, key);
      pending.push_back(exp);
      keys_to_send--;
    end else if (pick < key_percent + probe_percent) begin
      slot.kind = SLOT_PROBE;
    end else begin
      slot.kind = SLOT_EMPTY;
    end
    for (int l = 0; l < int'(CUT_LEVELS); l++) begin
      cut_req[l] = (cut_wq[l].size() > 0) ? cut_wq[l][0] : '0;
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
      rule_req[b] = (rule_wq[b].size() > 0) ? rule_wq[b][0] : '0;
    end
    #1;
    // acked writes are performed at the coming edge
    for (int l = 0; l < int'(CUT_LEVELS); l++) begin
      check(!cut_ack[l] || cut_req[l].valid, "cut ack without a request");
      if (cut_ack[l] && cut_req[l].valid) begin
        cut_mem[l][cut_req[l].addr] = cut_req[l].data;
        void'(cut_wq[l].pop_front());
      end
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
      check(!rule_ack[b] || rule_req[b].valid, "rule ack without a request");
      if (rule_ack[b] && rule_req[b].valid) begin
        rule_mem[b][rule_req[b].addr] = rule_req[b].data;
        void'(rule_wq[b].pop_front());
      end
    end
  endtask

  // Every cycle is driven by this one process, so drive_cycle has one call site: Verilator
  // inlines a task at each call, and the phase tasks' copies were most of the C++.
  event cycle_start;
  event cycle_done;
  always @(cycle_start) begin
    drive_cycle();
    ->cycle_done;
  end

  // At a falling edge: drive the cycle, back once the inputs are applied.
  task automatic step_cycle();
    ->cycle_start;
    @(cycle_done);
  endtask

  task automatic run_cycles(input int n);
    repeat (n) begin
      @(negedge clk);
      step_cycle();
    end
  endtask

  // Run until the keys are sent and every queued write is in memory.
  task automatic run_until_done(input int limit);
    int n = 0;
    while ((keys_to_send > 0 || writes_pending()) && n < limit) begin
      @(negedge clk);
      step_cycle();
      n++;
    end
    check(n < limit, "traffic or writes did not finish");
  endtask

  task automatic drain();
    int saved = key_percent;
    keys_to_send = 0;
    run_cycles(PIPE_LAT + 4);
    check(pending.size() == 0, "results missing after drain");
    key_percent = saved;
  endtask

  task automatic flip_root(input acl_table tbl);
    @(negedge clk);
    root_wr_next.valid = 1'b1;
    root_wr_next.table_id = ACL_TABLE_W'(tbl.table_id);
    root_wr_next.root = tbl.root;
    root_wr_table = tbl;
    root_wr_pending = 1;
    step_cycle();
  endtask

  function automatic bit events_match(input string phase);
    bit ok = 1;
    int total = 0;
    foreach (evt_seen[k]) total += evt_seen[k];
    if (total > 0) $display("%s: %0d ECC events", phase, total);
    foreach (evt_expected[k]) begin
      int seen = evt_seen.exists(k) ? evt_seen[k] : 0;
      if (seen != evt_expected[k]) begin
        check(0, $sformatf(
              "%s: event %h seen %0d times, expected %0d", phase, k, seen, evt_expected[k]));
        ok = 0;
      end
    end
    foreach (evt_seen[k]) begin
      if (!evt_expected.exists(k)) begin
        check(0, $sformatf("%s: unexpected ECC event %h (%0d)", phase, k, evt_seen[k]));
        ok = 0;
      end
    end
    evt_expected.delete();
    evt_seen.delete();
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  acl_table tbl_a;
  acl_table tbl_b;
  acl_table tbl_leaf;
  acl_table tbl_tie;
  acl_table tbl_empty;
  acl_table tbl_a2;
  acl_table tbl_ones;

  initial begin
    int row;
    int level;
    int unsigned checked_before;
    rst_n = 1'b0;
    slot = '0;
    root_wr = '0;
    root_wr_next = '0;
    for (int l = 0; l < int'(CUT_LEVELS); l++) begin
      cut_req[l]  = '0;
      cut_next[l] = 0;
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_req[b] = '0;
    for (int t = 0; t < int'(ACL_TABLES); t++) live[t] = empty_table(t, 1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Never flipped tables, and acl_table past ACL_TABLES: bad_acl_table.
    key_tables = '{0, 3, 9, 15, 16, 40, 63};
    keys_to_send = 500;
    run_until_done(5000);
    drain();
    check(keys_checked == 500, $sformatf("%0d of 500 results", keys_checked));
    void'(events_match("invalid tables"));
    finish_test("invalid_tables");

    // Compile tables; write them while keys to unflipped tables run.
    tbl_leaf = compile_leaf_table(4, 1'b0);
    tbl_tie = compile_leaf_table(5, 1'b1);
    tbl_ones = compile_ones_table(8);
    bucket_reserve = 160;  // for the replacement of table 1 and the full-rate rows
    tbl_a = compile_cut_table(1, 600);
    tbl_b = compile_cut_table(2, 600);
    tbl_empty = empty_table(6, 1'b1);
    $display("table 1: %0d rules, %0d leaves; table 2: %0d rules, %0d leaves", tbl_a.rules.size(),
             tbl_a.leaf_row.size(), tbl_b.rules.size(), tbl_b.leaf_row.size());
    key_tables   = '{1, 2, 4, 5, 6, 8};
    keys_to_send = 3000;
    run_until_done(200000);
    check(!writes_pending(), "writes still queued");
    drain();
    void'(events_match("load"));
    finish_test("writes_under_traffic");

    flip_root(tbl_a);
    flip_root(tbl_b);
    flip_root(tbl_leaf);
    flip_root(tbl_tie);
    flip_root(tbl_empty);
    flip_root(tbl_ones);

    // Random lookups over all tables, mixed with empty and probe slots.
    checked_before = keys_checked;
    key_tables = '{0, 1, 2, 4, 5, 6, 7, 8, 20};
    keys_to_send = keys_per_phase;
    run_until_done(10 * keys_per_phase);
    drain();
    void'(events_match("lookup"));
    $display("lookups: %0d checked, %0d hits", keys_checked - checked_before, hits_seen);
    check(hits_seen > keys_per_phase / 4, "too few hits to mean anything");
    check(level5_buckets > 0, "no key reached a bucket through a level-5 cut");
    finish_test("random_lookup");

    // Leading-ones example alone: every depth of the dst cut, level-5 buckets.
    checked_before = keys_checked;
    hits_seen = 0;
    level5_buckets = 0;
    key_tables = '{8};
    keys_to_send = keys_per_phase;
    run_until_done(10 * keys_per_phase);
    drain();
    void'(events_match("leading ones"));
    $display("leading ones: %0d checked, %0d hits, %0d through the level-5 cut",
             keys_checked - checked_before, hits_seen, level5_buckets);
    check(hits_seen > keys_per_phase / 2, "too few hits in the leading-ones table");
    check(level5_buckets > keys_per_phase / 20, "too few keys through the level-5 cut");
    finish_test("level5_leading_ones");

    // Back-to-back keys: every slot a key, so writes wait for walks that end.
    key_percent   = 100;
    probe_percent = 0;
    for (level = 0; level < int'(CUT_LEVELS); level++) begin
      row = alloc_cut(level, 16);
      for (int i = 0; i < 16; i++) queue_cut(level, row + i, ilx_cut_node_t'({$urandom, $urandom}));
    end
    for (int i = 0; i < 8; i++) begin
      row = alloc_bucket();
      for (int b = 0; b < int'(RULES_PER_BUCKET); b++) queue_rule(b, row, random_rule(tbl_a));
    end
    key_tables   = '{0, 1, 2, 4};
    keys_to_send = 2000;
    run_until_done(4000);
    drain();
    key_percent   = 80;
    probe_percent = 5;
    void'(events_match("full rate"));
    finish_test("full_rate");

    // Replace table 1 under traffic: new tree in fresh rows, then the flip.
    bucket_reserve = 0;
    tbl_a2 = compile_cut_table(1, 600);
    $display("table 1 replaced: %0d rules, %0d leaves; %0d bucket rows used", tbl_a2.rules.size(),
             tbl_a2.leaf_row.size(), bucket_next);
    key_tables   = '{1, 2};
    keys_to_send = keys_per_phase;
    run_until_done(100000);
    check(!writes_pending(), "replacement writes still queued");
    flip_root(tbl_a2);
    keys_to_send = keys_per_phase / 2;
    run_until_done(100000);
    drain();
    void'(events_match("replace"));
    finish_test("replace_under_traffic");

    // Single-bit errors in words on live paths: corrected, answer unchanged,
    // one corrected event per read.
    row = int'(tbl_b.root.row);
    flip_bit(0, 0, row, $urandom_range(CUT_DATA_W + CUT_CHECK_W - 1, 0));
    for (level = 1; level < int'(CUT_LEVELS); level++) begin
      for (int n = 0; n < 3; n++) begin
        row = tbl_b.cut_rows[level][$urandom_range(tbl_b.cut_rows[level].size()-1, 0)];
        flip_bit(0, level, row, $urandom_range(CUT_DATA_W + CUT_CHECK_W - 1, 0));
      end
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
      flip_bit(1, b, tbl_b.leaf_row[b%tbl_b.leaf_row.size()], $urandom_range(
               RULE_DATA_W + RULE_CHECK_W - 1, 0));
    end
    flip_bit(1, 0, int'(tbl_leaf.root.row), 3);
    key_tables   = '{2, 4};
    keys_to_send = keys_per_phase;
    run_until_done(10 * keys_per_phase);
    drain();
    check(events_match("single-bit"), "single-bit events");
    finish_test("ecc_single_bit");

    // Second bit in some of the same words: uncorrectable, acl_ecc with the
    // default action for every key that reads them.
    // the root keeps its single-bit error: keys get past it to the deeper faults
    for (level = 1; level < int'(CUT_LEVELS); level++) begin
      row = tbl_b.cut_rows[level][$urandom_range(tbl_b.cut_rows[level].size()-1, 0)];
      flip_bit(0, level, row, CUT_DATA_W + 2);
      flip_bit(0, level, row, 5);
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b += 3) begin
      row = tbl_b.leaf_row[b%tbl_b.leaf_row.size()];
      flip_bit(1, b, row, RULE_DATA_W + 1);
    end
    flip_bit(1, 0, int'(tbl_leaf.root.row), 200);
    checked_before = keys_checked;
    ecc_results = 0;
    keys_to_send = keys_per_phase;
    run_until_done(10 * keys_per_phase);
    drain();
    check(events_match("double-bit"), "double-bit events");
    $display("double-bit: %0d of %0d results with acl_ecc", ecc_results,
             keys_checked - checked_before);
    check(ecc_results > 0 && ecc_results < keys_checked - checked_before,
          "double-bit phase should give a mix of clean and acl_ecc results");
    finish_test("ecc_double_bit");

    $display("%0d keys checked, %0d hits", keys_checked, hits_seen);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  initial begin
    #200ms;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end
endmodule
