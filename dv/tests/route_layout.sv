// Installs the layout model as the default FREE_WORDS predictor (every route test compares
// the allocator's free words with it at its quiescent points), and the synthetic table
// generator as the loader of the full-size runs.
package route_layout_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_table_tb_pkg::*;

  // Loads the default synthetic table (interface sizes) through the command port.
  class route_table_loader extends ilx_table_loader;
    virtual task load(ilx_env env);
      ilx_table_gen gen;
      tbl_route_t routes[$];
      ilx_cmd q[$];
      int unsigned n_oom;
      gen = new();
      gen.make(routes);
      // The write monitor walks a table again after every visible write: too slow at
      // 100K routes per table.
      env.mem_check   = 0;
      env.mem.enabled = 0;
      tb_info($sformatf("loading %0d routes", routes.size()));
      foreach (routes[i]) begin
        ilx_cmd c;
        c = env.host.insert(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix,
                            routes[i].nh);
        c.allow_oom = 1;
        if (i % 16 == 0)
          env.keys.gen.add_target(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix);
        q.push_back(c);
        if (q.size() >= 8) begin
          c = q.pop_front();
          env.host.wait_done(c);
          if (c.status == ST_OUT_OF_MEMORY) n_oom++;
        end
        if (i % 10_000 == 0) tb_info($sformatf("  %0d sent, %0d out of memory", i, n_oom));
      end
      foreach (q[i]) begin
        env.host.wait_done(q[i]);
        if (q[i].status == ST_OUT_OF_MEMORY) n_oom++;
      end
      tb_metric("perf_load_out_of_memory", n_oom, "0");
    endtask
  endclass

  function automatic bit install();
    ilx_layout_model   lm = new();
    route_table_loader tl = new();
    layout_model = lm;
    table_loader = tl;
    return 1;
  endfunction

  bit installed = install();
endpackage
