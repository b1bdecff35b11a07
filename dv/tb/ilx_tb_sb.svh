// Scoreboard: results in key order with matching tags, each equal to the reference answer at
// one epoch between the key's entry epoch and the epoch when the result left the block.

// One key from accept to check.
class ilx_sb_item;
  ilx_key_t key;
  ilx_result_t res;
  longint unsigned t_acc;  // accept cycle
  longint unsigned t_valid;  // first cycle its result was valid at the port
  longint unsigned t_out;  // result transfer cycle
  epoch_t lo;  // epoch certainly reached before accept
  int unsigned n_acc;  // commands accepted before the key
  int unsigned n_out;  // commands accepted before the result left
  int unsigned gen;  // reset generation
  epoch_t top_entry;  // the top's epoch register in the accept cycle
  epoch_t top_exit;  // and in the cycle the result left
  epoch_t exit_hi;  // entry epoch of a key accepted once this result had left
  bit has_exit_hi;
endclass

// ACL half of a result; the ACL side of the testbench installs one.
virtual class ilx_acl_checker;
  // 1 when the ACL fields of res are the answer of table key.acl_table at epoch e.
  pure virtual function bit acl_ok(ilx_key_t key, ilx_result_t res, epoch_t e);
  pure virtual function string expected(ilx_key_t key, epoch_t e);
endclass

class ilx_scoreboard;
  ilx_ref_route model;
  ilx_cmd_host host;
  ilx_acl_checker acl;  // null: ACL fields are not checked
  bit lpm_ecc_ok;  // a result flagged lpm_ecc is counted, not compared (ECC tests)

  ilx_sb_item inflight[$];
  ilx_sb_item pending[$];
  int unsigned n_exit_hi;  // pending[0 .. n_exit_hi-1] have exit_hi
  longint unsigned n_results;
  longint unsigned n_checked;
  longint unsigned n_dropped;  // dropped by a reset before they could be checked
  longint unsigned n_lpm_ecc;
  longint unsigned n_spanning;  // results whose epoch range held more than one epoch
  longint unsigned n_unclaimed;  // keys that entered in an epoch no completion carried
  longint unsigned head_valid_since;
  bit head_valid;

  // latency accept -> result valid, per family, over results accepted while measuring
  bit lat_measuring;
  int unsigned lat_max[2];
  int unsigned lat_min[2];
  longint unsigned lat_n[2];
  longint unsigned lat_from_cycle;  // only keys accepted at or after this cycle

  function new(ilx_ref_route model, ilx_cmd_host host);
    this.model = model;
    this.host  = host;
  endfunction

  function void start_latency(longint unsigned from_cycle = 0);
    lat_measuring = 1;
    lat_from_cycle = from_cycle;
    lat_max = '{0, 0};
    lat_min = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};
    lat_n = '{0, 0};
  endfunction

  function void stop_latency();
    lat_measuring = 0;
  endfunction

  function void on_accept(ilx_key_t k, epoch_t top_epoch);
    ilx_sb_item it = new();
    it.key = k;
    it.top_entry = top_epoch;
    it.t_acc = tb_cycle;
    it.lo = host.epoch_lo;
    it.n_acc = host.n_accepted();
    it.gen = host.gen;
    inflight.push_back(it);
  endfunction

  // Called every cycle with the port's valid (before on_result of the same cycle).
  function void watch_valid(bit valid);
    if (valid && !head_valid) begin
      head_valid = 1;
      head_valid_since = tb_cycle;
    end
  endfunction

  function void on_result(ilx_result_t r, epoch_t top_epoch);
    ilx_sb_item  it;
    int unsigned lat;
    n_results++;
    if (inflight.size() == 0) begin
      tb_error($sformatf("result tag %0h with no key in flight", r.tag));
      head_valid = 0;
      return;
    end
    it = inflight.pop_front();
    it.res = r;
    it.t_out = tb_cycle;
    it.top_exit = top_epoch;
    it.t_valid = head_valid ? head_valid_since : tb_cycle;
    it.n_out = host.n_accepted();
    head_valid = 0;
    if (r.tag != it.key.tag) begin
      tb_error($sformatf(
               "result tag %0h, expected %0h (key lost, duplicated or reordered)", r.tag, it.key.tag
               ));
      // Resynchronise on the tag if it is further down the queue.
      foreach (inflight[i])
      if (inflight[i].key.tag == r.tag) begin
        repeat (i + 1) it = inflight.pop_front();
        it.res   = r;
        it.t_out = tb_cycle;
        it.n_out = host.n_accepted();
        break;
      end
      if (r.tag != it.key.tag) return;
    end
    // This key entered after the earlier results left: its entry epoch bounds their exit.
    begin
      epoch_t e = entry_epoch(it.lo, r.epoch);
      while (n_exit_hi < pending.size() && pending[n_exit_hi].t_out <= it.t_acc) begin
        pending[n_exit_hi].exit_hi = e;
        pending[n_exit_hi].has_exit_hi = 1;
        n_exit_hi++;
      end
    end
    lat = int'(it.t_valid - it.t_acc);
    if (lat_measuring && it.t_acc >= lat_from_cycle) begin
      if (lat > lat_max[it.key.af]) lat_max[it.key.af] = lat;
      if (lat < lat_min[it.key.af]) lat_min[it.key.af] = lat;
      lat_n[it.key.af]++;
    end
    pending.push_back(it);
  endfunction

  // Check every result whose bounds are known: the completions of commands accepted before
  // it left, and a later key's entry epoch (unless no key is left in flight to give one).
  function void process();
    while (pending.size() != 0 && host.known_upto(
        pending[0].n_out
    ) && (pending[0].has_exit_hi || inflight.size() == 0)) begin
      if (n_exit_hi != 0) n_exit_hi--;
      check(pending.pop_front());
    end
    if (pending.size() != 0) model.floor = pending[0].lo;
    else if (inflight.size() != 0) model.floor = inflight[0].lo;
    else model.floor = host.epoch_lo;
  endfunction

  // Entry epoch from its 8 low bits: the first value at or above the lower bound.
  static function epoch_t entry_epoch(epoch_t lo, logic [7:0] low);
    return lo + epoch_t'(8'(low - lo[7:0]));
  endfunction

  virtual function bit route_matches(ilx_sb_item it, epoch_t e, output string want);
    ilx_route_ans_t a;
    logic [63:0] addr;
    ilx_result_t r = it.res;
    if (it.key.vrf >= TB_VRF_COUNT) begin
      want = "bad_vrf, no hit, next hop 0";
      return r.errors.bad_vrf && !r.route_hit && r.next_hop == '0;
    end
    addr = it.key.af ? it.key.dst[127:64] : {it.key.dst[127:96], 32'h0};
    a = model.lookup(it.key.vrf, it.key.af, addr, e);
    want = a.hit ? $sformatf("hit nh %0h len %0d", a.nh, a.len) : "miss";
    if (r.errors.bad_vrf) return 0;
    if (!a.hit) return !r.route_hit && r.next_hop == '0;
    return r.route_hit && r.next_hop == a.nh && int'(r.route_len) == a.len;
  endfunction

  function void check(ilx_sb_item it);
    epoch_t e0;
    epoch_t hi_acc;
    epoch_t hi;
    string want;
    string want_hi;
    string acl_want;
    bit ok;
    n_checked++;
    e0 = entry_epoch(it.lo, it.res.epoch);
    // Completions bound the entry epoch from above, give or take epochs that no completion
    // carries (a delete built in scratch moves its array out by a second visible write).
    hi_acc = host.epoch_hi(it.n_acc, it.gen) + host.n_deletes;
    hi = host.epoch_hi(it.n_out, it.gen) + host.n_deletes;
    if (e0 > hi_acc) begin
      tb_error($sformatf(
               "tag %0h: entry epoch (low bits %0h) not in [%0d, %0d] known at accept (cycle %0d)",
               it.key.tag,
               it.res.epoch,
               it.lo,
               hi_acc,
               it.t_acc
               ));
      return;
    end
    if (!tb_ports_only && e0 != it.top_entry) begin
      tb_error($sformatf(
               "tag %0h: result epoch %0h, the epoch register held %0d at accept (cycle %0d)",
               it.key.tag,
               it.res.epoch,
               it.top_entry,
               it.t_acc
               ));
      return;
    end
    if (e0 > host.epoch_hi(it.n_acc, it.gen)) n_unclaimed++;
    if (it.has_exit_hi && it.exit_hi < hi) hi = it.exit_hi;
    if (!tb_ports_only && it.top_exit < hi) hi = it.top_exit;
    if (hi < e0) begin
      tb_error($sformatf(
               "tag %0h: entry epoch %0d above the epoch %0d when it left", it.key.tag, e0, hi));
      return;
    end
    if (it.res.errors.lpm_ecc && lpm_ecc_ok) begin
      n_lpm_ecc++;
      return;
    end
    if (hi > e0) n_spanning++;
    ok = 0;
    for (epoch_t e = e0; e <= hi && !ok; e++) begin
      if (!route_matches(it, e, want)) continue;
      if (acl != null && !acl.acl_ok(it.key, it.res, e)) continue;
      ok = 1;
    end
    if (!ok) begin
      void'(route_matches(it, e0, want));
      void'(route_matches(it, hi, want_hi));
      acl_want = acl != null ? {" acl ", acl.expected(it.key, e0)} : "";
      tb_error($sformatf(
               "tag %0h vrf %0d %s dst %h (accepted cycle %0d): got hit %0d nh %0h len %0d bad_vrf %0d lpm_ecc %0d acl %0h/%0d/%0d; expected at epoch %0d: %s%s; at %0d: %s",
               it.key.tag,
               it.key.vrf,
               af_name(
                   it.key.af
               ),
               it.key.dst,
               it.t_acc,
               it.res.route_hit,
               it.res.next_hop,
               it.res.route_len,
               it.res.errors.bad_vrf,
               it.res.errors.lpm_ecc,
               it.res.acl_action,
               it.res.acl_rule,
               it.res.acl_hit,
               e0,
               want,
               acl_want,
               hi,
               want_hi
               ));
    end
    if (it.res.errors.lpm_ecc && !lpm_ecc_ok)
      tb_error($sformatf("tag %0h: lpm_ecc set with no error injected", it.key.tag));
  endfunction

  // Keys in flight are dropped by a reset; results already out are checked if their
  // bounds do not rest on commands the reset cut off.
  function void on_reset();
    while (pending.size() != 0 && pending[0].n_out <= host.first_aborted && host.known_upto(
        pending[0].n_out
    ))
    check(pending.pop_front());
    n_dropped += pending.size();
    pending.delete();
    inflight.delete();
    head_valid = 0;
  endfunction

  function bit idle();
    return inflight.size() == 0 && pending.size() == 0;
  endfunction
endclass
