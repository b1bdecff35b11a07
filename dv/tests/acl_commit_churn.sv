// Route churn during an ACL commit: route commands flow past the staged ACL writes (the
// host keeps at most ACL_STAGE_DEPTH writes per bank outstanding), and their command time
// during the commit is reported against the route targets; key intake during the commit.
package acl_commit_churn_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class acl_commit_churn_test extends ilx_acl_test;
    logic [63:0] loaded[$];
    int unsigned loaded_len[$];
    bit loaded_af[$];
    longint unsigned t_sum, t_max, t_n;
    longint unsigned stall_cycles[$];  // key offered, not taken, output ready
    bit watching;

    task watch_intake();
      forever begin
        @(posedge env.vif.clk);
        if (watching && env.vif.key_valid === 1'b1 && env.vif.key_ready !== 1'b1)
          stall_cycles.push_back(tb_cycle);
      end
    endtask

    // First 64-cycle span with more than one refused key, for the failure report.
    function string worst_span();
      for (int i = 0; i + 1 < stall_cycles.size(); i++)
      if (stall_cycles[i+1] - stall_cycles[i] < 64) begin
        string s;
        s = "";
        for (int j = i; j < stall_cycles.size() && stall_cycles[j] < stall_cycles[i] + 64; j++)
        s = {s, $sformatf(" %0d", stall_cycles[j])};
        return s;
      end
      return " none";
    endfunction

    function new();
      super.new("acl_commit_churn");
      max_cycles = 4_000_000;
    endfunction

    function logic [63:0] rand_prefix(bit af, int unsigned len);
      logic [63:0] p;
      p = tb_rand64();
      if (!af) p[63:56] = 8'd20 + 8'(tb_rand(0, 3));  // a few clusters
      else p[63:48] = 16'h2001 + 16'(tb_rand(0, 3));
      return prefix_mask(p, len);
    endfunction

    // One churn command (insert of a new route or delete of a loaded one); returns its time.
    task churn_one(output longint unsigned cycles);
      ilx_cmd c;
      if (loaded.size() < 40 || tb_chance(55)) begin
        bit af = tb_chance(30);
        int unsigned len = af ? tb_rand(20, 64) : tb_rand(12, 32);
        logic [63:0] p = rand_prefix(af, len);
        c = env.host.insert(0, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
        env.keys.gen.add_target(0, af, len, p);
        env.host.wait_done(c);
        if (c.status == ST_OK) begin
          loaded.push_back(p);
          loaded_len.push_back(len);
          loaded_af.push_back(af);
        end
      end else begin
        int unsigned k = tb_rand(0, loaded.size() - 1);
        c = env.host.delete(0, loaded_af[k], loaded_len[k], loaded[k]);
        env.host.wait_done(c);
        loaded.delete(k);
        loaded_len.delete(k);
        loaded_af.delete(k);
      end
      cycles = c.duration();
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc;
      bit done;
      longint unsigned d;
      int unsigned n_rules;
      n_rules = (TB_RULES_PER_BUCKET >= 8) ? 2048 : 1024;
      env.keys.gen.vrfs = '{0};
      for (int i = 0; i < 60; i++) churn_one(d);
      make_rules(31, n_rules, rules);
      acl.replace(1, rules, 16'h1111, st, fc);  // a live tree, so the commit also frees one
      acl_keys.aim(1, rules);
      make_rules(32, n_rules, rules);
      acl_keys.aim(1, rules);
      done = 0;
      // Intake is measured with the output ready: end the stall burst in progress and
      // let the credits it held come back before the first window.
      env.sink.stall_pct = 0;
      env.sink.left = 0;
      env.wait_cycles(env.sink.burst_max + 8);
      env.keys.start_measure();
      fork
        watch_intake();
      join_none
      watching = 1;
      fork
        begin
          acl.replace(1, rules, 16'h2222, st, fc);
          done = 1;
        end
        while (!done) begin
          churn_one(d);
          if (!done) begin
            t_sum += d;
            t_n++;
            if (d > t_max) t_max = d;
          end
        end
      join
      env.keys.stop_measure();
      watching = 0;
      tb_info($sformatf(
              "refused keys during the commit: %0d; first 64-cycle span with two or more at cycles%s",
              stall_cycles.size(),
              worst_span()
              ));
      begin
        string first;
        first = "";
        foreach (stall_cycles[i]) if (i < 40) first = {first, $sformatf(" %0d", stall_cycles[i])};
        tb_info($sformatf("first refused cycles:%s", first));
        // Commands in flight around the first refusal, for the failure report.
        if (stall_cycles.size() != 0)
          foreach (env.host.accepted[i]) begin
            ilx_cmd c = env.host.accepted[i];
            if (c.t_first + 16 >= stall_cycles[0] && c.t_first <= stall_cycles[0] + 8)
              tb_info($sformatf(
                      "  around it: %s first beat %0d, completed %0d (%s)",
                      c.describe(),
                      c.t_first,
                      c.t_done,
                      c.status.name()
                      ));
          end
      end
      if (st != ST_OK) tb_error($sformatf("replacement during churn: %s", st.name()));
      tb_metric("acl_commit_cycles", acl.commit_cycles, "info");
      tb_metric("route_cmds_during_commit", t_n, "info");
      tb_metric("route_cmd_mean_cycles_during_commit", t_n ? (t_sum + t_n / 2) / t_n : 0, "<=4000");
      tb_metric("route_cmd_worst_cycles_during_commit", t_max, "<=40000");
      tb_metric("keys_per_64_min_commit_churn", env.keys.win_min, ">=63");
      if (t_n == 0) tb_error("no route command completed during the commit");
      if (t_n != 0 && (t_sum / t_n > 4000 || t_max > 40000))
        tb_error("route command time during the commit above its target");
      if (env.keys.win_count != 0 && env.keys.win_min < 63)
        tb_error("key intake below 63/64 during the commit");
    endtask
  endclass

  acl_commit_churn_test acl_commit_churn_inst = new();
endpackage
