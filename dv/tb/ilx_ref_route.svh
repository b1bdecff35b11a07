// Route reference model: the route set of every (VRF, family) at every epoch, answered by
// a linear longest-match scan over the lengths present; independent of the trie layout.

// Version history of one route or default: value in force from each epoch on.
class ilx_route_hist;
  epoch_t epoch[$];
  bit valid[$];
  logic [NH_W-1:0] nh[$];

  function void add(epoch_t e, bit v, logic [NH_W-1:0] hop, epoch_t floor);
    // Drop versions superseded before the oldest epoch still queried.
    while (epoch.size() > 1 && epoch[1] <= floor) begin
      void'(epoch.pop_front());
      void'(valid.pop_front());
      void'(nh.pop_front());
    end
    if (epoch.size() > 0 && epoch[$] == e) begin
      valid[$] = v;
      nh[$] = hop;
    end else begin
      epoch.push_back(e);
      valid.push_back(v);
      nh.push_back(hop);
    end
  endfunction

  function bit at(epoch_t e, output logic [NH_W-1:0] hop);
    hop = '0;
    for (int i = epoch.size() - 1; i >= 0; i--) begin
      if (epoch[i] <= e) begin
        hop = nh[i];
        return valid[i];
      end
    end
    return 0;
  endfunction
endclass

// Live routes of one table, for flush and status prediction.
class ilx_route_set;
  logic [NH_W-1:0] nh[logic [83:0]];
endclass

typedef struct {
  bit hit;
  logic [NH_W-1:0] nh;
  int unsigned len;
} ilx_route_ans_t;

class ilx_ref_route;
  // Route key {vrf 12, af 1, len 7, masked prefix 64}
  ilx_route_hist routes[logic [83:0]];
  ilx_route_hist defaults[logic [12:0]];
  ilx_route_set live[logic [12:0]];
  logic [64:0] lens_used[logic [12:0]];  // lengths ever inserted per table
  epoch_t floor;  // oldest epoch a pending result may still ask for
  int unsigned live_count;

  static function logic [83:0] rkey(logic [11:0] vrf, bit af, int unsigned len,
                                    logic [63:0] prefix);
    return {vrf, af, 7'(len), prefix_mask(prefix, len)};
  endfunction

  static function logic [12:0] tkey(logic [11:0] vrf, bit af);
    return {vrf, af};
  endfunction

  function void reset();
    routes.delete();
    defaults.delete();
    live.delete();
    lens_used.delete();
    floor = 0;
    live_count = 0;
  endfunction

  // Current (latest) state, for predicting command status.
  function bit has_route(logic [11:0] vrf, bit af, int unsigned len, logic [63:0] prefix);
    logic [12:0] t = tkey(vrf, af);
    if (len == 0) return has_default(vrf, af);
    return live.exists(t) && live[t].nh.exists(rkey(vrf, af, len, prefix));
  endfunction

  function bit has_default(logic [11:0] vrf, bit af);
    logic [NH_W-1:0] hop;
    logic [12:0] t = tkey(vrf, af);
    if (!defaults.exists(t)) return 0;
    return defaults[t].at(64'hFFFF_FFFF_FFFF_FFFF, hop);
  endfunction

  function int unsigned table_size(logic [11:0] vrf, bit af);
    logic [12:0] t = tkey(vrf, af);
    return live.exists(t) ? live[t].nh.num() : 0;
  endfunction

  function void set_route(logic [11:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                          bit valid, logic [NH_W-1:0] hop, epoch_t e);
    logic [12:0] t = tkey(vrf, af);
    logic [83:0] k = rkey(vrf, af, len, prefix);
    if (len == 0) begin
      if (!defaults.exists(t)) defaults[t] = new();
      defaults[t].add(e, valid, hop, floor);
      return;
    end
    if (!routes.exists(k)) routes[k] = new();
    routes[k].add(e, valid, hop, floor);
    if (!live.exists(t)) live[t] = new();
    if (!lens_used.exists(t)) lens_used[t] = '0;
    lens_used[t][len] = 1'b1;
    if (valid) begin
      if (!live[t].nh.exists(k)) live_count++;
      live[t].nh[k] = hop;
    end else if (live[t].nh.exists(k)) begin
      live[t].nh.delete(k);
      live_count--;
    end
  endfunction

  // Empty the table and set its default, all at epoch e.
  function void flush(logic [11:0] vrf, bit af, bit default_valid, logic [NH_W-1:0] default_nh,
                      epoch_t e);
    logic [12:0] t = tkey(vrf, af);
    logic [83:0] k;
    logic [83:0] doomed[$];
    if (live.exists(t) && live[t].nh.first(k)) begin
      do doomed.push_back(k); while (live[t].nh.next(k));
    end
    foreach (doomed[i]) begin
      routes[doomed[i]].add(e, 1'b0, '0, floor);
      live[t].nh.delete(doomed[i]);
      live_count--;
    end
    set_route(vrf, af, 0, '0, default_valid, default_nh, e);
  endfunction

  // Longest match at epoch e over the 64-bit MSB-aligned route address.
  function ilx_route_ans_t lookup(logic [11:0] vrf, bit af, logic [63:0] addr, epoch_t e);
    ilx_route_ans_t ans;
    logic [12:0] t = tkey(vrf, af);
    logic [83:0] k;
    logic [NH_W-1:0] hop;
    ans.hit = 0;
    ans.nh  = '0;
    ans.len = 0;
    if (lens_used.exists(t)) begin
      for (int len = int'(max_route_len(af)); len >= 1; len--) begin
        if (!lens_used[t][len]) continue;
        k = rkey(vrf, af, len, addr);
        if (routes.exists(k) && routes[k].at(e, hop)) begin
          ans.hit = 1;
          ans.nh  = hop;
          ans.len = len;
          return ans;
        end
      end
    end
    if (defaults.exists(t) && defaults[t].at(e, hop)) begin
      ans.hit = 1;
      ans.nh  = hop;
    end
    return ans;
  endfunction

  // All live routes of one table as {len, prefix, nh} triples (for tests).
  function void routes_of(logic [11:0] vrf, bit af, ref int unsigned lens[$],
                          ref logic [63:0] prefixes[$], ref logic [NH_W-1:0] hops[$]);
    logic [12:0] t = tkey(vrf, af);
    logic [83:0] k;
    lens.delete();
    prefixes.delete();
    hops.delete();
    if (!live.exists(t) || !live[t].nh.first(k)) return;
    do begin
      lens.push_back(int'(k[70:64]));
      prefixes.push_back(k[63:0]);
      hops.push_back(live[t].nh[k]);
    end while (live[t].nh.next(
        k
    ));
  endfunction
endclass
