// Command host: encodes command packets, drives the AXI4-Stream command port, collects
// completions by tag, checks route statuses against the route model and feeds it epochs.

// One command packet and its completion.
class ilx_cmd;
  int unsigned idx;  // order in which the first beat was accepted
  logic [TAG_W-1:0] tag;
  ilx_opcode_e opcode;
  // route fields (INSERT, DELETE, FLUSH); nh is the default for FLUSH
  logic [VRF_W-1:0] vrf;
  bit af;
  int unsigned len;
  logic [PREFIX_W-1:0] prefix;
  logic [NH_W-1:0] nh;
  bit default_valid;
  // beats as sent
  logic [AXIS_W-1:0] beats[$];
  bit lasts[$];
  bit raw;  // hand-built packet (hostile framing): status is checked by the test
  bit allow_oom;  // OUT_OF_MEMORY is an acceptable outcome
  bit allow_ecc;  // ECC_ERROR is an acceptable outcome
  bit allow_cpl_ecc;  // the test made this completion's FIFO word uncorrectable
  // completion
  ilx_status_e status;
  epoch_t epoch;
  logic [31:0] data;
  bit cpl_ecc;  // completion bit 88: the word was uncorrectable in the completion FIFO
  bit changed;  // made a visible change (claims its epoch)
  longint unsigned t_queued;
  longint unsigned t_first;  // first beat accepted
  longint unsigned t_done;  // completion accepted
  bit accepted;
  bit done;
  bit aborted;  // dropped by a reset

  function string describe();
    string s;
    case (opcode)
      OP_ROUTE_INSERT:
      s = $sformatf("INSERT vrf %0d %s %h/%0d nh %0h", vrf, af_name(af), prefix, len, nh);
      OP_ROUTE_DELETE: s = $sformatf("DELETE vrf %0d %s %h/%0d", vrf, af_name(af), prefix, len);
      OP_ROUTE_FLUSH:
      s = $sformatf("FLUSH vrf %0d %s default %0d/%0h", vrf, af_name(af), default_valid, nh);
      OP_ROUTE_RECLAIM: s = "RECLAIM";
      OP_ACL_REBUILD_CODE:
      s = $sformatf("ACL_REBUILD pool %0d phase %0d", beats[0][37:35], beats[0][32]);
      OP_ACL_CLAIM_CODE:
      s = $sformatf("ACL_CLAIM pool %0d base %0d order %0d", beats[0][49:47], beats[0][46:35],
                    beats[0][34:32]);
      default: s = $sformatf("opcode %0d", opcode);
    endcase
    return $sformatf("cmd #%0d tag %0h %s", idx, tag, s);
  endfunction

  function longint unsigned duration();
    return t_done - t_first;
  endfunction
endclass

// Hook for completions of other command classes (the ACL side registers one).
virtual class ilx_cpl_listener;
  pure virtual function void on_cpl(ilx_cmd c);
endclass

class ilx_cmd_host;
  virtual ilx_tb_if vif;
  ilx_ref_route model;
  ilx_cpl_listener listeners[$];

  // knobs
  int unsigned cmd_gap_pct = 0;  // idle cycles between beats
  int unsigned cpl_stall_pct = 0;  // completion tready low
  bit cpl_hold;  // completion tready held low
  int unsigned max_outstanding = 0;  // 0: no limit on commands sent but not complete
  bit allow_ecc_error;  // ECC_ERROR acceptable for every route command (ECC tests)

  // state
  ilx_cmd send_q[$];  // waiting to send
  ilx_cmd by_tag[logic [TAG_W-1:0]];
  ilx_cmd accepted[$];  // by idx
  epoch_t pmax[$];  // running max of completion epochs over accepted[gen_start..i]
  int unsigned gen_start;  // first command after the last reset
  int unsigned gen;  // resets so far
  int unsigned gen_starts[$];  // first command of each generation
  int unsigned n_done_prefix;  // accepted[0 .. n_done_prefix-1] are all done
  int unsigned first_aborted;  // first command index dropped by the last reset
  epoch_t epoch_lo;  // largest epoch seen in a completion since reset
  epoch_t last_route_epoch;
  bit claimed[epoch_t];
  logic [TAG_W-1:0] next_tag;
  int unsigned outstanding;
  int unsigned n_route_cpl;
  int unsigned n_deletes;  // deletes that changed the table since reset
  ilx_cmd route_order[$];  // route commands awaiting completion, in order

  // beat being driven
  ilx_cmd cur;
  int unsigned cur_beat;
  bit cur_valid;
  longint unsigned n_cmds_done;

  function new(virtual ilx_tb_if vif, ilx_ref_route model);
    this.vif = vif;
    this.model = model;
    next_tag = 16'h0001;
    first_aborted = '1;
    gen_starts.push_back(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Encoding (Ilex-LPM interface, Commands)
  // ---------------------------------------------------------------------------
  static function logic [AXIS_W-1:0] header(ilx_opcode_e code, int unsigned nbeats,
                                            logic [TAG_W-1:0] tag);
    ilx_cmd_hdr_t h;
    h = '0;
    h.code = code;
    h.beats = 2'(nbeats);
    h.tag = tag;
    return AXIS_W'(h);
  endfunction

  static function logic [AXIS_W-1:0] route_beat(ilx_opcode_e code, logic [TAG_W-1:0] tag,
                                                logic [VRF_W-1:0] vrf, bit af, int unsigned len,
                                                logic [63:0] prefix, logic [NH_W-1:0] nh);
    ilx_cmd_route_body_t b;
    b = '0;
    b.vrf = vrf;
    b.af = af;
    b.len = LEN_W'(len);
    b.prefix = prefix;
    b.next_hop = nh;
    return {b, header(code, 1, tag) [31:0]};
  endfunction

  static function logic [AXIS_W-1:0] flush_beat(logic [TAG_W-1:0] tag, logic [VRF_W-1:0] vrf,
                                                bit af, bit default_valid,
                                                logic [NH_W-1:0] default_nh);
    ilx_cmd_flush_body_t b;
    b = '0;
    b.vrf = vrf;
    b.af = af;
    b.default_valid = default_valid;
    b.default_nh = default_nh;
    return {b, header(OP_ROUTE_FLUSH, 1, tag) [31:0]};
  endfunction

  // Route commands: completions in order within the class (Ilex-LPM interface,
  // ACL commands: the route class and the ACL class).
  static function bit is_route_op(ilx_opcode_e op);
    return op inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ROUTE_FLUSH, OP_ROUTE_RECLAIM};
  endfunction

  function logic [TAG_W-1:0] alloc_tag();
    while (by_tag.exists(next_tag) || next_tag == '0) next_tag++;
    alloc_tag = next_tag;
    next_tag++;
  endfunction

  function void enqueue(ilx_cmd c);
    c.tag = alloc_tag();
    c.beats[0][23:8] = c.tag;
    c.t_queued = tb_cycle;
    by_tag[c.tag] = c;
    send_q.push_back(c);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue (non-blocking: returns the record; wait_done() blocks on it)
  // ---------------------------------------------------------------------------
  function ilx_cmd route(ilx_opcode_e op, logic [VRF_W-1:0] vrf, bit af, int unsigned len,
                         logic [63:0] prefix, logic [NH_W-1:0] nh = '0);
    ilx_cmd c = new();
    c.opcode = op;
    c.vrf = vrf;
    c.af = af;
    c.len = len;
    c.prefix = prefix;
    c.nh = nh;
    c.beats.push_back(route_beat(op, '0, vrf, af, len, prefix, nh));
    c.lasts.push_back(1'b1);
    enqueue(c);
    return c;
  endfunction

  function ilx_cmd insert(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                          logic [NH_W-1:0] nh);
    return route(OP_ROUTE_INSERT, vrf, af, len, prefix, nh);
  endfunction

  function ilx_cmd delete(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix);
    return route(OP_ROUTE_DELETE, vrf, af, len, prefix, '0);
  endfunction

  function ilx_cmd flush(logic [VRF_W-1:0] vrf, bit af, bit default_valid,
                         logic [NH_W-1:0] default_nh);
    ilx_cmd c = new();
    c.opcode = OP_ROUTE_FLUSH;
    c.vrf = vrf;
    c.af = af;
    c.default_valid = default_valid;
    c.nh = default_nh;
    c.beats.push_back(flush_beat('0, vrf, af, default_valid, default_nh));
    c.lasts.push_back(1'b1);
    enqueue(c);
    return c;
  endfunction

  // ROUTE_RECLAIM has no body; the model sees no table change.
  function ilx_cmd reclaim();
    ilx_cmd c = new();
    c.opcode = OP_ROUTE_RECLAIM;
    c.beats.push_back(header(OP_ROUTE_RECLAIM, 1, '0));
    c.lasts.push_back(1'b1);
    enqueue(c);
    return c;
  endfunction

  // Any packet given as beats; the host writes a fresh tag into beat 0 [23:8]. Well-formed
  // ACL packets set raw = 0 so their completions reach the listeners as normal commands.
  function ilx_cmd packet(logic [AXIS_W-1:0] beats[$], bit lasts[$], bit raw = 1);
    ilx_cmd c = new();
    c.opcode = ilx_opcode_e'(beats[0][3:0]);
    c.raw = raw;
    c.beats = beats;
    c.lasts = lasts;
    enqueue(c);
    return c;
  endfunction

  task wait_done(ilx_cmd c);
    while (!c.done) @(posedge vif.clk);
  endtask

  task wait_idle();
    while (outstanding != 0 || send_q.size() != 0 || cur_valid) @(posedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Epoch bounds for the scoreboard
  // ---------------------------------------------------------------------------
  function int unsigned n_accepted();
    return accepted.size();
  endfunction

  // Completions of the first n accepted commands have all arrived.
  function bit known_upto(int unsigned n);
    return n <= n_done_prefix;
  endfunction

  // Largest epoch any of the first n accepted commands can have made visible, for a key of
  // generation g (the epoch restarts at 0 with every reset).
  function epoch_t epoch_hi(int unsigned n, int unsigned g);
    if (n <= gen_starts[g]) return 0;
    return pmax[n-1];
  endfunction

  function void advance_prefix();
    while (n_done_prefix < accepted.size() && accepted[n_done_prefix].done) begin
      epoch_t e = accepted[n_done_prefix].aborted ? 0 : accepted[n_done_prefix].epoch;
      if (n_done_prefix == gen_start || n_done_prefix == 0) pmax.push_back(e);
      else pmax.push_back(e > pmax[n_done_prefix-1] ? e : pmax[n_done_prefix-1]);
      n_done_prefix++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle sampling and driving (called by the environment at each clock edge)
  // ---------------------------------------------------------------------------
  function void sample_cpl();
    ilx_cpl_beat_t b;
    ilx_cmd c;
    if (!(vif.rst_ni && vif.cpl_tvalid && vif.cpl_tready)) return;
    b = ilx_cpl_beat_t'(vif.cpl_tdata);
    if (vif.cpl_tlast !== 1'b1) tb_error("completion beat without tlast");
    if (!by_tag.exists(b.tag)) begin
      tb_error($sformatf(
               "completion with unknown tag %0h (opcode %0d status %0d)", b.tag, b.opcode, b.status
               ));
      return;
    end
    c = by_tag[b.tag];
    by_tag.delete(b.tag);
    c.status = b.status;
    c.epoch = epoch_t'(b.epoch);
    c.data = b.data;
    c.cpl_ecc = vif.cpl_tdata[CPL_ECC_BIT];
    c.t_done = tb_cycle;
    if (tb_verbose)
      tb_info($sformatf(
              "completion %s: %s epoch %0d data %0h", c.describe(), b.status.name(), b.epoch, b.data
              ));
    if (!c.accepted)
      tb_error($sformatf("completion before the command was sent: %s", c.describe()));
    if (b.opcode != ilx_opcode_e'(c.beats[0][3:0]))
      tb_error($sformatf("completion opcode %0d for %s", b.opcode, c.describe()));
    if (vif.cpl_tdata[AXIS_W-1:CPL_ECC_BIT+1] != '0)
      tb_error($sformatf("completion reserved bits set for %s", c.describe()));
    if (c.cpl_ecc && !c.allow_cpl_ecc)
      tb_error($sformatf("completion of %s has its ecc bit set, nothing was injected", c.describe()
               ));
    if (c.epoch > epoch_lo) epoch_lo = c.epoch;
    if (!c.raw && is_route_op(c.opcode)) route_cpl(c);
    if (!c.raw && c.opcode == OP_ACL_FLIP && c.status == ST_OK) claim(c);
    c.done = 1;
    outstanding--;
    n_cmds_done++;
    foreach (listeners[i]) listeners[i].on_cpl(c);
    advance_prefix();
  endfunction

  function void claim(ilx_cmd c);
    c.changed = 1;
    if (claimed.exists(c.epoch))
      tb_error($sformatf("epoch %0d reported by two visible changes (%s)", c.epoch, c.describe()));
    claimed[c.epoch] = 1;
  endfunction

  // Route statuses follow the Ilex-LPM interface (Completion, Route commands).
  function void route_cpl(ilx_cmd c);
    ilx_status_e ok[$];
    bit bad_len;
    bit bad_vrf;
    bit exists;
    logic [NH_W-1:0] old_nh;
    if (route_order.size() == 0 || route_order[0] != c)
      tb_error($sformatf("route completion out of order: %s", c.describe()));
    foreach (route_order[i])
    if (route_order[i] == c) begin
      route_order.delete(i);
      break;
    end
    n_route_cpl++;
    // ROUTE_RECLAIM: OK, no visible write; its epoch is the one at completion.
    if (c.opcode == OP_ROUTE_RECLAIM) begin
      if (c.status != ST_OK)
        tb_error($sformatf("%s completed %s, expected OK", c.describe(), c.status.name()));
      if (c.epoch < last_route_epoch)
        tb_error($sformatf(
                 "%s epoch %0d below the previous route completion's %0d",
                 c.describe(),
                 c.epoch,
                 last_route_epoch
                 ));
      else last_route_epoch = c.epoch;
      return;
    end
    bad_len = c.opcode != OP_ROUTE_FLUSH && c.len > max_route_len(c.af);
    bad_vrf = c.vrf >= TB_VRF_COUNT;
    if (bad_len) ok.push_back(ST_BAD_LENGTH);
    if (bad_vrf) ok.push_back(ST_BAD_VRF);
    exists = !bad_len && !bad_vrf && model.has_route(c.vrf, c.af, c.len, c.prefix);
    if (!bad_len && !bad_vrf) begin
      case (c.opcode)
        OP_ROUTE_INSERT: begin
          ok.push_back(exists ? ST_REPLACED : ST_OK);
          if (c.allow_oom) ok.push_back(ST_OUT_OF_MEMORY);
        end
        OP_ROUTE_DELETE: ok.push_back(exists ? ST_OK : ST_NOT_FOUND);
        default: ok.push_back(ST_OK);
      endcase
      if (c.allow_ecc || allow_ecc_error) ok.push_back(ST_ECC_ERROR);
    end
    if (!(c.status inside {ok}))
      tb_error($sformatf("%s completed %s, expected %p", c.describe(), c.status.name(), ok));
    if (c.epoch < last_route_epoch)
      tb_error($sformatf(
               "%s epoch %0d below the previous route completion's %0d",
               c.describe(),
               c.epoch,
               last_route_epoch
               ));
    // Apply what the block reports so one mismatch does not cascade.
    case (c.opcode)
      OP_ROUTE_INSERT:
      if (c.status inside {ST_OK, ST_REPLACED}) begin
        old_nh = ~c.nh;
        if (c.status == ST_REPLACED && model.has_route(c.vrf, c.af, c.len, c.prefix)) begin
          if (c.len != 0)
            old_nh = model.live[ilx_ref_route::tkey(
                c.vrf, c.af
            )].nh[ilx_ref_route::rkey(
                c.vrf, c.af, c.len, c.prefix
            )];
          else
            void'(model.defaults[ilx_ref_route::tkey(
                c.vrf, c.af
            )].at(
                64'hFFFF_FFFF_FFFF_FFFF, old_nh
            ));
        end
        if (c.status == ST_OK || old_nh != c.nh) begin
          if (c.epoch <= last_route_epoch)
            tb_error($sformatf(
                     "%s changed the table without a new epoch (%0d)", c.describe(), c.epoch));
          claim(c);
        end
        model.set_route(c.vrf, c.af, c.len, c.prefix, 1'b1, c.nh, c.epoch);
      end
      OP_ROUTE_DELETE:
      if (c.status == ST_OK) begin
        if (c.epoch <= last_route_epoch)
          tb_error($sformatf("%s changed the table without a new epoch (%0d)", c.describe(), c.epoch
                   ));
        claim(c);
        n_deletes++;
        model.set_route(c.vrf, c.af, c.len, c.prefix, 1'b0, '0, c.epoch);
      end
      default:
      if (c.status == ST_OK) begin
        if (c.epoch <= last_route_epoch)
          tb_error($sformatf("%s changed the table without a new epoch (%0d)", c.describe(), c.epoch
                   ));
        claim(c);
        model.flush(c.vrf, c.af, c.default_valid, c.nh, c.epoch);
      end
    endcase
    if (c.epoch > last_route_epoch) last_route_epoch = c.epoch;
  endfunction

  function void sample_cmd();
    if (!(vif.rst_ni && vif.cmd_tvalid && vif.cmd_tready && cur_valid)) return;
    if (cur_beat == 0) begin
      cur.idx = accepted.size();
      cur.accepted = 1;
      cur.t_first = tb_cycle;
      if (tb_verbose) tb_info($sformatf("sent %s", cur.describe()));
      accepted.push_back(cur);
      if (!cur.raw && is_route_op(cur.opcode)) route_order.push_back(cur);
    end
    cur_beat++;
    cur_valid = 0;
  endfunction

  function void drive();
    if (!vif.rst_ni) begin
      vif.cmd_tvalid <= 1'b0;
      vif.cpl_tready <= 1'b0;
      return;
    end
    vif.cpl_tready <= !cpl_hold && !tb_chance(cpl_stall_pct);
    if (cur_valid) return;  // hold the beat until it is taken
    if (cur != null && cur_beat >= cur.beats.size()) cur = null;
    if (cur == null && send_q.size() != 0 &&
        (max_outstanding == 0 || outstanding < max_outstanding)) begin
      cur = send_q.pop_front();
      cur_beat = 0;
      outstanding++;
    end
    if (cur != null && !tb_chance(cmd_gap_pct)) begin
      vif.cmd_tvalid <= 1'b1;
      vif.cmd_tdata  <= cur.beats[cur_beat];
      vif.cmd_tlast  <= cur.lasts[cur_beat];
      cur_valid = 1;
    end else begin
      vif.cmd_tvalid <= 1'b0;
      vif.cmd_tdata  <= 'x;
      vif.cmd_tlast  <= 1'bx;
    end
  endfunction

  // Reset drops every queued and unfinished command; they never complete.
  function void on_reset();
    ilx_cmd open[$];
    first_aborted = accepted.size();
    foreach (accepted[i]) if (!accepted[i].done && i < first_aborted) first_aborted = i;
    foreach (by_tag[t]) open.push_back(by_tag[t]);
    foreach (open[i]) begin
      open[i].aborted = 1;
      open[i].done = 1;
    end
    by_tag.delete();
    send_q.delete();
    route_order.delete();
    cur = null;
    cur_valid = 0;
    outstanding = 0;
    advance_prefix();
    gen_start = accepted.size();
    gen++;
    gen_starts.push_back(gen_start);
    epoch_lo = 0;
    last_route_epoch = 0;
    n_deletes = 0;
    claimed.delete();
  endfunction
endclass
