// ACL_WRITE_NODE range checks (Ilex-LPM interface, ACL commands): each bad word
// completes BAD_COMMAND and writes nothing. The bad words are aimed at live rows on the
// deepest path of a tree with a row at every level (five cut levels, leaves at level 5), so
// keys that walk it (checked against the linear scan) would see a word that landed; edge
// cases just inside the limits go to free rows and complete OK.
package acl_node_range_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class acl_node_range_test extends ilx_deep_acl_test;
    localparam int unsigned TABLE_ID = 21;
    int unsigned live_row[CUT_LEVELS];
    int unsigned n_bad;
    int unsigned n_good;

    function new();
      super.new("acl_node_range", TABLE_ID);
      max_cycles = 2_000_000;
    endfunction

    static function ilx_cut_node_t cut_word(
        int unsigned field_a, int unsigned lsb_a, int unsigned nbits_a, int unsigned field_b,
        int unsigned lsb_b, int unsigned nbits_b, int unsigned child_base);
      ilx_cut_node_t w;
      w = '0;
      w.kind = ACL_KIND_CUT;
      w.field_a = ilx_acl_field_e'(field_a);
      w.lsb_a = 7'(lsb_a);
      w.nbits_a = 3'(nbits_a);
      w.field_b = ilx_acl_field_e'(field_b);
      w.lsb_b = 7'(lsb_b);
      w.nbits_b = 3'(nbits_b);
      w.child_base = CUT_PTR_W'(child_base);
      return w;
    endfunction

    // One bad write into a live row; keys keep walking it meanwhile.
    task bad_write(string what, int unsigned level, int unsigned row, ilx_cut_node_t node);
      ilx_cmd c;
      logic [31:0] e0, e1;
      n_bad++;
      env.apb.rd(REG_EPOCH, e0);
      tb_info($sformatf("bad node write: %s (level %0d row %0d word %010h)", what, level, row, node
              ));
      c = env.host.packet('{node_beat(level, row, node)}, '{1}, 1);
      acl.wait_cmd(c);
      if (c.status != ST_BAD_COMMAND)
        tb_error($sformatf("%s: status %s, expected BAD_COMMAND", what, c.status.name()));
      env.apb.rd(REG_EPOCH, e1);
      if (e1 != e0) tb_error($sformatf("%s: epoch moved from %0d to %0d", what, e0, e1));
      env.wait_cycles(300);  // keys through the row would show a word that landed
    endtask

    task good_write(string what, int unsigned level, int unsigned row, ilx_cut_node_t node);
      ilx_cmd c;
      n_good++;
      c = env.host.packet('{node_beat(level, row, node)}, '{1}, 1);
      acl.wait_cmd(c);
      if (c.status != ST_OK)
        tb_error($sformatf(
                 "%s (level %0d row %0d): status %s, expected OK", what, level, row, c.status.name()
                 ));
    endtask

    virtual task run();
      ilx_rule_t   rules[$];
      ilx_status_e st;
      ilx_cmd fc, c;
      ilx_key_t k;
      acl_answer_t ans;
      string why;
      int unsigned width[NUM_FIELDS];
      int unsigned spare[CUT_LEVELS];
      env.keys.gen.vrfs = '{0};
      env.insert(0, 1, 0, '0, 20'h700, c);
      make_chain(1, rules, 34);
      acl.replace(TABLE_ID, rules, 16'h0B0B, st, fc);
      if (st != ST_OK) begin
        tb_error($sformatf("loading the chain set: %s", st.name()));
        return;
      end
      // Live rows: the path of a key with 34 leading ones reads one row at every level.
      k = '0;
      k.af = 1;
      k.dst = run_addr(34, 1);
      void'(acl.images[TABLE_ID].walk(acl.roots[TABLE_ID], k, ans, why));
      foreach (live_row[l]) begin
        if (acl.images[TABLE_ID].path_rows[l] < 0) begin
          tb_error($sformatf("the chain tree has no row at level %0d", l));
          return;
        end
        live_row[l] = acl.images[TABLE_ID].path_rows[l];
      end
      tb_info($sformatf("live rows on the deepest path: %p", live_row));
      env.wait_cycles(2000);
      for (int f = 0; f < NUM_FIELDS; f++) width[f] = field_width(f);
      // Level out of range (the row numbers exist at every real level).
      bad_write("level 6", 6, live_row[0], cut_word(ACL_FIELD_DST, 120, 2, 0, 0, 0, 0));
      bad_write("level 7", 7, live_row[1], '0);
      // Kind 3.
      begin
        ilx_cut_node_t w;
        w = cut_word(ACL_FIELD_DST, 122, 6, 0, 0, 0, 0);
        w.kind = ilx_acl_kind_e'(3);
        bad_write("kind 3", 0, live_row[0], w);
      end
      // Field code 7 in either window.
      bad_write("field_a 7", 1, live_row[1], cut_word(7, 0, 2, 0, 0, 0, 0));
      bad_write("field_b 7", 2, live_row[2], cut_word(ACL_FIELD_DST, 100, 2, 7, 0, 2, 0));
      // More than six bits in all.
      bad_write("nbits 4 + 3", 0, live_row[0], cut_word(
                ACL_FIELD_DST, 120, 4, ACL_FIELD_SRC, 60, 3, 0));
      bad_write("nbits 6 + 6", 3, live_row[3], cut_word(
                ACL_FIELD_DST, 100, 6, ACL_FIELD_SRC, 40, 6, 0));
      bad_write("nbits_a 7", 4, live_row[4], cut_word(ACL_FIELD_DST, 100, 7, 0, 0, 0, 0));
      // A window past its field's top bit, field by field, in window a and in window b.
      for (int f = 0; f < NUM_FIELDS; f++) begin
        int unsigned lvl;
        lvl = f % 5;
        bad_write($sformatf("field %0d lsb %0d nbits 2", f, width[f] - 1), lvl, live_row[lvl],
                  cut_word(f, width[f] - 1, 2, 0, 0, 0, 0));
        bad_write($sformatf("field_b %0d lsb %0d nbits 2", f, width[f] - 1), lvl + 1,
                  live_row[lvl+1], cut_word(ACL_FIELD_DST, 64, 1, f, width[f] - 1, 2, 0));
      end
      bad_write("sport lsb 127 nbits 1", 0, live_row[0], cut_word(
                ACL_FIELD_SPORT, 127, 1, 0, 0, 0, 0));
      // Child rows past the bank: CUT_DEPTH below level 5, RULE_ROWS at level 5.
      // Bases are aligned, so child_base | (2^n - 1) passes the end only from the end on.
      if (TB_CUT_DEPTH < (1 << CUT_PTR_W))
        bad_write("child rows past CUT_DEPTH", 2, live_row[2], cut_word(
                  ACL_FIELD_DST, 100, 2, 0, 0, 0, TB_CUT_DEPTH));
      bad_write("level-5 child_base at RULE_ROWS", 5, live_row[5], cut_word(
                ACL_FIELD_DST, 90, 1, 0, 0, 0, TB_RULE_ROWS));
      bad_write("level-5 child_base 0xFFF", 5, live_row[5], cut_word(
                ACL_FIELD_SPORT, 0, 3, 0, 0, 0, 12'hFFF));
      if (TB_RULE_ROWS < (1 << RULE_ROW_W)) begin
        ilx_cut_node_t w;
        w = '0;
        w.kind = ACL_KIND_LEAF;
        w.child_base = CUT_PTR_W'(TB_RULE_ROWS);
        bad_write("leaf bucket at RULE_ROWS", 3, live_row[3], w);
      end
      // Just inside the limits, into free rows of every level: accepted.
      for (int l = 0; l < CUT_LEVELS; l++) begin
        int unsigned base;
        acl.alloc(l, 2, st, base);
        if (st != ST_OK) begin
          tb_error($sformatf("ACL_ALLOC of 4 rows at level %0d: %s", l, st.name()));
          return;
        end
        spare[l] = base;
      end
      good_write("six bits in all", 0, spare[0], cut_word(
                 ACL_FIELD_DST, 126, 2, ACL_FIELD_DSCP, 2, 4, 0));
      good_write("window b of zero bits at lsb 127, field 6", 1, spare[1], cut_word(
                 ACL_FIELD_FLAGS, 5, 3, ACL_FIELD_FLAGS, 127, 0, 0));
      good_write("top bits of src and sport", 2, spare[2], cut_word(
                 ACL_FIELD_SRC, 63, 1, ACL_FIELD_SPORT, 11, 5, 0));
      good_write("empty node", 3, spare[3], '0);
      good_write("child rows up to CUT_DEPTH - 1", 4, spare[4], cut_word(
                 ACL_FIELD_PROTO, 4, 4, 0, 0, 0, TB_CUT_DEPTH - 16));
      good_write("level-5 child rows up to RULE_ROWS - 1", 5, spare[5], cut_word(
                 ACL_FIELD_DST, 90, 2, 0, 0, 0, TB_RULE_ROWS - 4));
      begin
        ilx_cut_node_t w;
        w = '0;
        w.kind = ACL_KIND_LEAF;
        w.child_base = CUT_PTR_W'(TB_RULE_ROWS - 1);
        good_write("leaf of the last bucket", 5, spare[5] + 1, w);
      end
      for (int l = 0; l < CUT_LEVELS; l++) begin
        acl.free(l, spare[l], 2, c);
        acl.wait_cmd(c);
        if (c.status != ST_OK) tb_error($sformatf("ACL_FREE at level %0d: %s", l, c.status.name()));
      end
      env.wait_cycles(3000);
      tb_metric("acl_node_bad_writes", n_bad, "info");
      tb_metric("acl_node_edge_writes", n_good, "info");
      tb_metric("acl_node_checked", acl_check.n_checked, "info");
      if (acl_check.n_hits < 2000) tb_error("too few ACL hits checked");
    endtask
  endclass

  acl_node_range_test acl_node_range_inst = new();
endpackage
