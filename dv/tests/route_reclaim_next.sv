// The route command right after a ROUTE_RECLAIM, alone or with an ACL_FLIP to an empty root
// sent at a range of offsets after the reclaim's completion, with and without keys; every
// status, epoch, lookup and FREE_WORDS checked against the reference models.
package route_reclaim_next_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ilx_ref_acl_pkg::*;
  import ilx_route_tb_pkg::*;

  typedef enum {
    NEXT_SAME_NH,    // insert of a present route with its next hop: REPLACED, no visible write
    NEXT_NEW_NH,     // insert of a present route, new next hop: REPLACED, a visible write
    NEXT_NEW_ROUTE,  // insert of an absent route: OK
    NEXT_DELETE,     // delete of a present route: OK
    NEXT_ABSENT,     // delete of an absent route: NOT_FOUND, no visible write
    NEXT_FLUSH       // flush of a second table: OK
  } next_cmd_e;

  class route_reclaim_next_test extends ilx_route_ecc_test;
    localparam logic [VRF_W-1:0] MAIN_VRF = 1;  // IPv4 table under test
    localparam logic [VRF_W-1:0] FLUSH_VRF = 2;  // IPv6 table the flush cases empty
    localparam int unsigned FLIP_TABLE = 3;
    localparam int NO_FLIP = -1;

    next_cmd_e kind;
    bit with_keys;
    int unsigned n_routes;
    bit queued;  // the next command is queued behind the reclaim, else sent at its completion
    int flip_from;  // flip offsets after the reclaim's completion (cycles at the command port)
    int flip_to;
    int flip_step;

    ilx_ref_acl acl_model;
    ilx_acl_host acl;
    ilx_acl_check acl_check;
    int unsigned lens[$];  // the main table as loaded
    logic [63:0] prefixes[$];
    int unsigned n_cases;
    int unsigned n_overlap;  // cases whose flip reached the port before the command completed
    int unsigned n_flip_first;  // cases whose flip took the first new epoch
    bit vary_route;  // each case takes the next route of the table, else always the same one
    int unsigned case_len;  // nonzero: the table's last route has this length, and the cases
                            // use it (its depth sets when the command's visible write comes)
    int unsigned new_len;  // route added by the last NEXT_NEW_ROUTE case
    logic [63:0] new_prefix;

    function new(string name, next_cmd_e kind, bit with_keys, int unsigned n_routes, bit queued,
                 int flip_from, int flip_to = NO_FLIP, int flip_step = 1,
                 int unsigned case_len = 0);
      super.new(name);
      this.kind = kind;
      this.with_keys = with_keys;
      this.n_routes = n_routes;
      this.queued = queued;
      this.flip_from = flip_from;
      this.flip_to = (flip_to == NO_FLIP) ? flip_from : flip_to;
      this.flip_step = flip_step;
      vary_route = with_keys;
      this.case_len = case_len;
      max_cycles = 3_000_000;
    endfunction

    // Route keys as in every route test; ACL halves checked against the ACL model, which
    // learns each flip from its completion.
    virtual function void configure();
      super.configure();
      acl_model = new(TB_ACL_TABLES);
      acl = new(env, acl_model);
      acl_check = new(acl_model);
      env.sb.acl = acl_check;
      env.keys.enabled = with_keys;
      env.keys.gen.vrfs = '{MAIN_VRF, FLUSH_VRF};
    endfunction

    function bit visible_kind();
      return !(kind inside {NEXT_SAME_NH, NEXT_ABSENT});
    endfunction

    function ilx_status_e want_status();
      case (kind)
        NEXT_SAME_NH, NEXT_NEW_NH: return ST_REPLACED;
        NEXT_ABSENT: return ST_NOT_FOUND;
        default: return ST_OK;
      endcase
    endfunction

    // n distinct routes in one table, eight commands in flight; with case_len set, the last
    // one has that length.
    task load(logic [VRF_W-1:0] vrf, bit af, int unsigned n, ref int unsigned lens_o[$],
              ref logic [63:0] prefixes_o[$]);
      ilx_cmd q[$];
      bit taken[logic [83:0]];
      while (lens_o.size() < n) begin
        int unsigned len = (case_len != 0 && lens_o.size() == n - 1) ? case_len : pick_len(af);
        logic [63:0] p = pick_prefix(af, len);
        logic [83:0] k = ilx_ref_route::rkey(vrf, af, len, p);
        if (taken.exists(k)) continue;
        taken[k] = 1;
        lens_o.push_back(len);
        prefixes_o.push_back(p);
        q.push_back(env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF))));
        env.keys.gen.add_target(vrf, af, len, p);
        if (q.size() >= 8) env.expect_status(q.pop_front(), ST_OK);
      end
      foreach (q[i]) env.expect_status(q[i], ST_OK);
    endtask

    // The flush table: three routes and a default.
    task load_flush_table();
      ilx_cmd c;
      ins_expect(FLUSH_VRF, 1, 20, v6(16'h2001, 16'h0db0, 0, 0), 20'h2A001, ST_OK);
      ins_expect(FLUSH_VRF, 1, 48, v6(16'h2001, 16'h0db8, 16'h0042, 0), 20'h2A002, ST_OK);
      ins_expect(FLUSH_VRF, 1, 64, v6(16'h2001, 16'h0db8, 16'h0042, 16'h0007), 20'h2A003, ST_OK);
      ins(FLUSH_VRF, 1, 0, '0, 20'h2A000, c);
    endtask

    // Keys under every route of both tables, then quiet again (runs without keys).
    task lookup_burst();
      int unsigned l[$];
      logic [63:0] p[$];
      logic [NH_W-1:0] h[$];
      longint unsigned t0 = tb_cycle;
      if (with_keys) return;
      for (int t = 0; t < 2; t++) begin
        env.model.routes_of(t ? FLUSH_VRF : MAIN_VRF, t, l, p, h);
        foreach (l[i]) env.keys.gen.push_under(t ? FLUSH_VRF : MAIN_VRF, t, l[i], p[i], 2);
      end
      env.keys.enabled = 1;
      while (env.keys.gen.directed.size() != 0 && tb_cycle - t0 < 20_000) env.wait_cycles(1);
      env.wait_cycles(40);
      env.keys.enabled = 0;
      while ((env.keys.holding || !env.sb.idle()) && tb_cycle - t0 < 40_000) env.wait_cycles(1);
      if (!env.sb.idle()) tb_error("lookup burst: results missing");
    endtask

    // Index of the present route that case i works on.
    function int unsigned case_route(int unsigned i);
      if (vary_route) return i % lens.size();
      return (case_len != 0) ? lens.size() - 1 : 0;
    endfunction

    // An absent route beside present route r: its sibling, else a child one bit longer, else
    // a /24 of its own.
    function void new_route(int unsigned r, output int unsigned len, output logic [63:0] p);
      len = lens[r];
      p   = prefixes[r] ^ (64'h8000_0000_0000_0000 >> (len - 1));
      if (!env.model.has_route(MAIN_VRF, 0, len, p)) return;
      p = prefixes[r];
      if (len < 32 && !env.model.has_route(MAIN_VRF, 0, len + 1, p)) begin
        len++;
        return;
      end
      len = 24;
      p   = v4(10, 200, 0, 0);
    endfunction

    // The next route command of case i; the model predicts its status (command host).
    function ilx_cmd next_cmd(int unsigned i);
      int unsigned r = case_route(i);
      logic [NH_W-1:0] nh;
      case (kind)
        NEXT_SAME_NH, NEXT_NEW_NH: begin
          logic [83:0] k = ilx_ref_route::rkey(MAIN_VRF, 0, lens[r], prefixes[r]);
          nh = env.model.live[ilx_ref_route::tkey(MAIN_VRF, 0)].nh[k];
          if (kind == NEXT_NEW_NH) nh = nh + NH_W'(20'h101);
          return env.host.insert(MAIN_VRF, 0, lens[r], prefixes[r], nh);
        end
        NEXT_NEW_ROUTE: begin
          new_route(r, new_len, new_prefix);
          env.keys.gen.add_target(MAIN_VRF, 0, new_len, new_prefix);
          return env.host.insert(MAIN_VRF, 0, new_len, new_prefix, NH_W'(20'h70000 + i));
        end
        NEXT_DELETE: return env.host.delete(MAIN_VRF, 0, lens[r], prefixes[r]);
        NEXT_ABSENT: begin
          // One bit longer than a present route (its path exists), else its sibling.
          int unsigned len = (lens[r] < 32) ? lens[r] + 1 : lens[r];
          logic [63:0] pa = prefixes[r];
          if (len == lens[r] || env.model.has_route(MAIN_VRF, 0, len, pa))
            pa ^= 64'h8000_0000_0000_0000 >> (len - 1);
          if (env.model.has_route(MAIN_VRF, 0, len, pa)) pa = v4(10, 251, i & 8'hFF, 0);
          return env.host.delete(MAIN_VRF, 0, len, pa);
        end
        default: return env.host.flush(FLUSH_VRF, 1, 1, NH_W'(20'h2B000 + i));
      endcase
    endfunction

    // Put the table back as a case found it, so that every case starts alike.
    task restore(int unsigned i);
      int unsigned r = case_route(i);
      case (kind)
        NEXT_NEW_ROUTE: del_expect(MAIN_VRF, 0, new_len, new_prefix, ST_OK);
        NEXT_DELETE: ins_expect(MAIN_VRF, 0, lens[r], prefixes[r], NH_W'(20'h60000 + i), ST_OK);
        NEXT_FLUSH: load_flush_table();
        default: ;
      endcase
    endtask

    // ROUTE_RECLAIM, the next route command, and an ACL_FLIP to an empty root whose first
    // beat reaches the command port flip_at cycles after the reclaim's completion (NO_FLIP:
    // none). Checks the reclaim, the command's status and epoch, the flip's epoch, the
    // epoch register, that a command without a visible write writes no route word, and
    // FREE_WORDS; lookups are checked throughout by the scoreboard.
    task one_case(int unsigned i, int flip_at);
      ilx_cmd rc, nx, fl;
      ilx_acl_root_t root;
      ilx_rule_t none[$];
      int unsigned w[NUM_LPM_POOLS];
      logic [31:0] ep_reg;
      epoch_t ep0, ep1;
      longint unsigned writes0;
      int unsigned want_words;
      env.quiesce();
      env.apb.rd(REG_EPOCH, ep_reg);
      ep0 = epoch_t'(ep_reg);
      layout_words(w);
      want_words = sum_words(w);
      writes0 = env.mem.n_writes;
      rc = env.host.reclaim();
      if (queued) nx = next_cmd(i);
      env.host.wait_done(rc);
      if (!queued) nx = next_cmd(i);
      if (flip_at != NO_FLIP) begin
        // A command queued in cycle t reaches the port in cycle t + 2.
        while (longint'(tb_cycle) + 2 < longint'(rc.t_done) + flip_at) env.wait_cycles(1);
        root = '0;
        root.valid = 1;
        root.kind = ACL_KIND_EMPTY;
        root.default_action = ACTION_W'(16'hA000 + i);
        acl.flip(FLIP_TABLE, root, none, fl);
      end
      env.host.wait_done(nx);
      if (fl != null) acl.wait_cmd(fl);
      env.apb.rd(REG_EPOCH, ep_reg);
      ep1 = epoch_t'(ep_reg);
      n_cases++;
      tb_info($sformatf(
              "case %0d: %s after RECLAIM (%0d cycles): %s epoch %0d, done at +%0d%s",
              i,
              nx.describe(),
              rc.duration(),
              nx.status.name(),
              nx.epoch,
              longint'(nx.t_done) - longint'(rc.t_done),
              (fl == null) ? "" : $sformatf(
                  "; ACL_FLIP at +%0d, epoch %0d",
                  longint'(fl.t_first) - longint'(rc.t_done),
                  fl.epoch
              )
              ));
      // The reclaim: OK (checked by the host), no visible write, words of the live tries.
      if (rc.epoch != ep0)
        tb_error($sformatf("case %0d: ROUTE_RECLAIM epoch %0d, the epoch was %0d", i, rc.epoch, ep0
                 ));
      if (rc.data != want_words)
        tb_error($sformatf(
                 "case %0d: ROUTE_RECLAIM data %0d, the live tries hold %0d words",
                 i,
                 rc.data,
                 want_words
                 ));
      if (nx.status != want_status())
        tb_error($sformatf(
                 "case %0d: %s: %s, the case expects %s",
                 i,
                 nx.describe(),
                 nx.status.name(),
                 want_status().name()
                 ));
      // Epochs: each visible write takes the next epoch, in either order.
      if (fl != null) begin
        if (fl.t_first < nx.t_done) n_overlap++;
        if (visible_kind()) begin
          if (nx.epoch < ep0 + 1 || nx.epoch > ep0 + 2 || fl.epoch < ep0 + 1 ||
              fl.epoch > ep0 + 2 || nx.epoch == fl.epoch)
            tb_error($sformatf(
                     "case %0d: command epoch %0d and ACL_FLIP epoch %0d, expected %0d and %0d in either order",
                     i,
                     nx.epoch,
                     fl.epoch,
                     ep0 + 1,
                     ep0 + 2
                     ));
          if (fl.epoch == ep0 + 1) n_flip_first++;
        end else begin
          if (fl.epoch != ep0 + 1)
            tb_error($sformatf("case %0d: ACL_FLIP epoch %0d, expected %0d", i, fl.epoch, ep0 + 1));
          // Epoch at completion: before or after the flip's.
          if (nx.epoch != ep0 && nx.epoch != ep0 + 1)
            tb_error($sformatf(
                     "case %0d: %s epoch %0d, expected %0d or %0d",
                     i,
                     nx.describe(),
                     nx.epoch,
                     ep0,
                     ep0 + 1
                     ));
        end
      end else if (nx.epoch != ep0 + (visible_kind() ? 1 : 0))
        tb_error($sformatf(
                 "case %0d: %s epoch %0d, expected %0d",
                 i,
                 nx.describe(),
                 nx.epoch,
                 ep0 + (visible_kind() ? 1 : 0)
                 ));
      if (ep1 != ep0 + (visible_kind() ? 1 : 0) + (fl != null ? 1 : 0))
        tb_error($sformatf(
                 "case %0d: EPOCH %0d after the case, expected %0d",
                 i,
                 ep1,
                 ep0 + (visible_kind() ? 1 : 0) + (fl != null ? 1 : 0)
                 ));
      // Reclaim and a command without a visible write leave the route tables unwritten.
      if (!visible_kind() && env.mem.n_writes != writes0)
        tb_error($sformatf(
                 "case %0d: %0d route-table words written by the reclaim and %s",
                 i,
                 env.mem.n_writes - writes0,
                 nx.describe()
                 ));
      env.check_free_words($sformatf("case %0d", i));
      lookup_burst();
      restore(i);
    endtask

    virtual task run();
      int unsigned i = 0;
      // Diagnosis: +FLIP_FROM, +FLIP_TO and +FLIP_STEP replace the test's flip offsets.
      void'($value$plusargs("FLIP_FROM=%d", flip_from));
      void'($value$plusargs("FLIP_TO=%d", flip_to));
      void'($value$plusargs("FLIP_STEP=%d", flip_step));
      env.keys.gap_pct = 90;  // loading: idle cycles give update slots
      load(MAIN_VRF, 0, n_routes, lens, prefixes);
      if (kind == NEXT_FLUSH) load_flush_table();
      env.keys.gap_pct = 0;
      env.check_free_words("loaded");
      lookup_burst();
      if (flip_from == NO_FLIP) one_case(0, NO_FLIP);
      else
        for (int off = flip_from; off <= flip_to; off += flip_step) begin
          one_case(i, off);
          i++;
        end
      if (flip_from != NO_FLIP)
        tb_info($sformatf(
                "%0d cases, %0d with the flip at the port before the command's completion, %0d with the flip's epoch first",
                n_cases,
                n_overlap,
                n_flip_first
                ));
      if (flip_from != NO_FLIP && visible_kind() && n_overlap == 0)
        tb_error("no case had the ACL_FLIP sent while the command ran");
      settle(500);
    endtask
  endclass

  // ROUTE_RECLAIM, then (as the next route command) an insert of a present route with its
  // present next hop, under saturating keys: REPLACED, no visible write, the epoch stays.
  route_reclaim_next_test route_reclaim_same_nh_inst = new(
      "route_reclaim_same_nh", NEXT_SAME_NH, 1, 20, 0, route_reclaim_next_test::NO_FLIP
  );
  // ROUTE_RECLAIM with a new-route insert queued behind it and no keys; an ACL_FLIP to an
  // empty root 47 cycles after the reclaim's completion, while the insert runs. The new
  // route is the sibling of a /24 (its node at level 3): the flip then reaches the port
  // just before the insert's visible write.
  route_reclaim_next_test route_reclaim_insert_flip_inst = new(
      "route_reclaim_insert_flip", NEXT_NEW_ROUTE, 0, 30, 1, 47, 47, 1, 24
  );
  // Sweeps: each next command with the flip every 3 cycles over 0..100 without keys (every
  // 4 where the command makes no visible write), every 8 under saturating keys.
  route_reclaim_next_test route_reclaim_next_same_nh_inst = new(
      "route_reclaim_next_same_nh", NEXT_SAME_NH, 0, 20, 1, 0, 100, 4
  );
  route_reclaim_next_test route_reclaim_next_new_nh_inst = new(
      "route_reclaim_next_new_nh", NEXT_NEW_NH, 0, 20, 1, 0, 100, 3
  );
  route_reclaim_next_test route_reclaim_next_new_route_inst = new(
      "route_reclaim_next_new_route", NEXT_NEW_ROUTE, 0, 20, 1, 0, 100, 3
  );
  route_reclaim_next_test route_reclaim_next_delete_inst = new(
      "route_reclaim_next_delete", NEXT_DELETE, 0, 20, 1, 0, 100, 3
  );
  route_reclaim_next_test route_reclaim_next_absent_inst = new(
      "route_reclaim_next_absent", NEXT_ABSENT, 0, 20, 1, 0, 100, 4
  );
  route_reclaim_next_test route_reclaim_next_flush_inst = new(
      "route_reclaim_next_flush", NEXT_FLUSH, 0, 20, 1, 0, 100, 3
  );
  route_reclaim_next_test route_reclaim_next_same_nh_keys_inst = new(
      "route_reclaim_next_same_nh_keys", NEXT_SAME_NH, 1, 20, 1, 0, 100, 8
  );
  route_reclaim_next_test route_reclaim_next_new_nh_keys_inst = new(
      "route_reclaim_next_new_nh_keys", NEXT_NEW_NH, 1, 20, 1, 0, 100, 8
  );
  route_reclaim_next_test route_reclaim_next_new_route_keys_inst = new(
      "route_reclaim_next_new_route_keys", NEXT_NEW_ROUTE, 1, 20, 1, 0, 100, 8
  );
  route_reclaim_next_test route_reclaim_next_delete_keys_inst = new(
      "route_reclaim_next_delete_keys", NEXT_DELETE, 1, 20, 1, 0, 100, 8
  );
  route_reclaim_next_test route_reclaim_next_absent_keys_inst = new(
      "route_reclaim_next_absent_keys", NEXT_ABSENT, 1, 20, 1, 0, 100, 8
  );
  route_reclaim_next_test route_reclaim_next_flush_keys_inst = new(
      "route_reclaim_next_flush_keys", NEXT_FLUSH, 1, 20, 1, 0, 100, 8
  );
endpackage
