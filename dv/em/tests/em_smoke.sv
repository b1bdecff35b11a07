// Smoke test: init, insert / lookup / read row / delete of each kind, value bits below a
// kind's width, kind-3 keys, under saturating lookups with random output stalls.
package em_smoke_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_smoke_test extends em_test;
    function new();
      super.new("em_smoke");
      required = '{
          "init_done",
          "hit_kind_0",
          "hit_kind_1",
          "hit_kind_2",
          "miss",
          "bad_kind",
          "masked_value_equal",
          "rows_equal"
      };
      max_cycles = 200_000;
    endfunction

    virtual task run();
      em_cmd c;
      ilx_em_hkey_t keys[$];
      env.sink.stall_pct = 20;
      env.keys.enabled   = 1;
      // The worked keys of the exact-match block interface (Hash generator), one per kind.
      keys.push_back(em_ref_model::make_hkey(EM_KIND_IPV4, 12'd5, 128'h0A01_0203 << 96));
      keys.push_back(em_ref_model::make_hkey(
                     EM_KIND_IPV6, 12'd7, 128'h2001_0DB8_0000_0000_0000_0000_0000_0001));
      keys.push_back(em_ref_model::make_hkey(EM_KIND_LABEL, 12'd0, 128'(100000) << 108));
      foreach (keys[i]) env.keys.targets.push_back(keys[i]);
      env.keys.target_pct = 60;
      env.wait_cycles(200);
      foreach (keys[i]) begin
        env.insert(keys[i], 20'h100 + 20'(i), 12'h10 + 12'(i), c);
      end
      env.wait_cycles(300);
      // The IPv4 key with value bits [95:0] set names the same entry: REPLACED.
      c = env.host.insert(EM_KIND_IPV4, 12'd5, (128'h0A01_0203 << 96) | 128'hFFFF, 20'h100, 12'h10);
      env.wait_done(c);
      if (c.status() == EM_ST_REPLACED) tb_cover("masked_value_equal");
      env.wait_cycles(300);
      // EM_READ_ROW of each entry where the model holds it: the completion's row fields.
      foreach (keys[i]) begin
        int way, row;
        if (env.model.find_key(keys[i], way, row) != 1)
          tb_error($sformatf("model holds %s other than once", em_ref_model::key_str(keys[i])));
        else begin
          c = env.host.row_cmd(0, way, row);
          env.wait_done(c);
        end
      end
      foreach (keys[i]) env.delete_key(keys[i], c);
      env.delete_key(keys[0], c);  // absent now
      env.wait_cycles(300);
      env.drain();
      if (env.compare_rows("after smoke") == 0) tb_cover("rows_equal");
    endtask
  endclass

  em_smoke_test em_smoke_inst = new();
endpackage
