// Unit test of ilx_lpm_pipe: tables laid out by a software tree-bitmap builder,
// random keys at one per clock against a linear longest match, update-port
// traffic, probes, table switches, ECC faults with their route-table context,
// and reset under traffic.
module tb_lpm_pipe;
  import ilx_pkg::*;
  import lpm_model_pkg::*;

  parameter int unsigned VRF_COUNT = 64;
  parameter int unsigned NODE_DEPTH = 1024;
  parameter int unsigned RESULT_DEPTH = 4096;
  parameter int unsigned KEYS_PER_PHASE = 6000;
  parameter bit SMOKE = 1'b0;  // default-size build: fewer routes and keys

  localparam int unsigned MAX_PROBE_SPAN = VRF_STAGE_CYCLES + 2 + NODE_STAGE_CYCLES * (LEVELS - 1);

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  ilx_slot_t           slot;
  ilx_lpm_res_t        res;
  logic                retire_valid;
  logic                retire_tag;
  ilx_probe_rsp_t      probe_rsp;
  ilx_vrf_upd_req_t    vrf_req;
  logic                vrf_ack;
  ilx_vrf_upd_rsp_t    vrf_rsp;
  ilx_node_upd_req_t   node_req     [     LEVELS];
  logic                node_ack     [     LEVELS];
  ilx_node_upd_rsp_t   node_rsp     [     LEVELS];
  ilx_result_upd_req_t result_req;
  logic                result_ack;
  ilx_result_upd_rsp_t result_rsp;
  logic                vis_done;
  logic                init_done;
  ilx_ecc_evt_t        ecc_evt      [NUM_LPM_ECC];

  ilx_lpm_pipe #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) dut (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .key_pipe_slot_i       (slot),
      .lpm_top_res_o         (res),
      .lpm_key_retire_valid_o(retire_valid),
      .lpm_key_retire_tag_o  (retire_tag),
      .lpm_upd_probe_rsp_o   (probe_rsp),
      .upd_lpm_vrf_req_i     (vrf_req),
      .lpm_upd_vrf_ack_o     (vrf_ack),
      .lpm_upd_vrf_rsp_o     (vrf_rsp),
      .upd_lpm_node_req_i    (node_req),
      .lpm_upd_node_ack_o    (node_ack),
      .lpm_upd_node_rsp_o    (node_rsp),
      .upd_lpm_result_req_i  (result_req),
      .lpm_upd_result_ack_o  (result_ack),
      .lpm_upd_result_rsp_o  (result_rsp),
      .lpm_commit_vis_done_o (vis_done),
      .lpm_init_done_o       (init_done),
      .lpm_regs_ecc_o        (ecc_evt)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  typedef struct {
    ilx_slot_kind_e      kind;
    int unsigned         vidx;
    bit                  vrf_ok;
    logic [PREFIX_W-1:0] key;
    logic [TAG_W-1:0]    tag;
    logic [7:0]          epoch;
  } slot_rec_t;

  typedef struct {
    int unsigned cycle;
    route_set    rs;
  } vrf_version_t;

  typedef struct {
    int unsigned cycle;
    word_t       data;
    bit          corr;
    bit          uncorr;
  } rd_expect_t;

  typedef enum {
    MODE_IDLE,
    MODE_TRAFFIC
  } mode_e;

  table_model model;
  int unsigned cycle;  // number of the cycle ending at this edge
  int unsigned passed;
  int unsigned failed;
  mode_e mode;
  int unsigned empty_pct;
  int unsigned probe_pct;
  int unsigned bad_vrf_pct;
  int unsigned read_pct;  // chance per cycle of queueing an update read
  int unsigned keys_sent;
  int unsigned probes_sent;
  int unsigned results_checked;
  int unsigned probe_returns;
  int unsigned upd_reads_checked;
  int unsigned events_seen;
  int unsigned vis_writes;
  logic [TAG_W-1:0] next_tag;

  slot_rec_t slot_log[int unsigned];
  vrf_version_t vrf_hist[int unsigned][$];
  route_set vrf_pending[int unsigned];
  route_set live_sets[$];  // sets keys aim at, by vidx
  int unsigned live_vidx[$];
  upd_op_t upd_q[NUM_BANKS][$];
  rd_expect_t rd_expect[NUM_BANKS][$];
  int unsigned written[NUM_BANKS][$];  // addresses safe to read back
  ilx_probe_rsp_t probe_expect[int unsigned];
  int unsigned probe_done_cycle;
  int unsigned evt_seen[NUM_BANKS][int unsigned];
  int unsigned next_set_id;
  route_set inplace_set;  // version made visible by the pending node write
  int unsigned inplace_vidx;
  int unsigned inplace_writes;
  int unsigned upd_evt_pending[NUM_BANKS][int unsigned];  // faulty update reads not yet seen
  int unsigned ctx_lookup_events;
  int unsigned ctx_upd_events;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned bank_ram_id(int unsigned bank);
    if (bank == BANK_VRF) return RAM_ID_VRF;
    if (bank == BANK_RESULT) return RAM_ID_RESULT;
    return RAM_ID_NODE0 + bank;
  endfunction

  function automatic route_set version_at(int unsigned vidx, int unsigned at);
    route_set rs;
    rs = null;
    if (!vrf_hist.exists(vidx)) return null;
    foreach (vrf_hist[vidx][i]) if (vrf_hist[vidx][i].cycle < at) rs = vrf_hist[vidx][i].rs;
    return rs;
  endfunction

  // ---------------------------------------------------------------------------
  // Update ports
  // ---------------------------------------------------------------------------
  function automatic bit port_acked(int unsigned b);
    if (b == BANK_VRF) return vrf_ack;
    if (b == BANK_RESULT) return result_ack;
    return node_ack[b];
  endfunction

  function automatic bit port_valid(int unsigned b);
    if (b == BANK_VRF) return vrf_req.valid;
    if (b == BANK_RESULT) return result_req.valid;
    return node_req[b].valid;
  endfunction

  function automatic void rsp_of(int unsigned b, output bit valid, output word_t data,
                                 output bit corr, output bit uncorr);
    if (b == BANK_VRF) begin
      valid  = vrf_rsp.valid;
      data   = word_t'(vrf_rsp.data);
      corr   = vrf_rsp.ecc_corr;
      uncorr = vrf_rsp.ecc_uncorr;
    end else if (b == BANK_RESULT) begin
      valid  = result_rsp.valid;
      data   = word_t'(result_rsp.data);
      corr   = result_rsp.ecc_corr;
      uncorr = result_rsp.ecc_uncorr;
    end else begin
      valid  = node_rsp[b].valid;
      data   = word_t'(node_rsp[b].data);
      corr   = node_rsp[b].ecc_corr;
      uncorr = node_rsp[b].ecc_uncorr;
    end
  endfunction

  // Table context an update request names: any value the port must carry
  // through to the ECC event; a hash of the access keeps it stable per request.
  function automatic ilx_route_ctx_t upd_ctx(int unsigned bank, int unsigned addr);
    ilx_route_ctx_t ctx;
    ctx.vrf = VRF_W'(addr * 37 + bank * 11 + 5);
    ctx.af  = 1'((addr >> 1) ^ bank);
    return ctx;
  endfunction

  // Route table (vrf, af) of the live set that holds a word, if any.
  function automatic bit owner_ctx(int unsigned bank, int unsigned addr,
                                   output ilx_route_ctx_t ctx);
    ctx = '0;
    foreach (live_sets[s]) begin
      route_set rs;
      bit       found;
      rs = live_sets[s];
      found = 1'b0;
      if (bank < LEVELS) begin
        foreach (rs.node_at[bank][p]) if (rs.node_at[bank][p] == addr) found = 1'b1;
      end else if (bank == BANK_RESULT) begin
        foreach (rs.route_word[i]) if (rs.route_word[i] == addr) found = 1'b1;
      end
      if (found) begin
        ctx.vrf = VRF_W'(live_vidx[s] >> 1);
        ctx.af  = live_vidx[s][0];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void queue_op(upd_op_t op);
    upd_q[op.bank].push_back(op);
  endfunction

  function automatic void queue_read(int unsigned bank, int unsigned addr);
    upd_op_t op;
    op = '{bank: bank, addr: addr, data: '0, write: 1'b0, visible: 1'b0};
    queue_op(op);
  endfunction

  function automatic void queue_vrf_write(int unsigned vidx, route_set rs);
    upd_op_t op;
    op = '{bank: BANK_VRF, addr: vidx, data: model.vrf_word(rs), write: 1'b1, visible: 1'b1};
    vrf_pending[vidx] = rs;
    queue_op(op);
  endfunction

  function automatic bit ports_idle();
    foreach (upd_q[b]) if (upd_q[b].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // An access performed in the cycle just ended.
  function automatic void perform(upd_op_t op, ref bit vis);
    bit         uncorr;
    rd_expect_t rd;
    if (op.write) begin
      model.image[op.bank][op.addr] = op.data;
      written[op.bank].push_back(op.addr);
      if (op.visible) begin
        vis = 1'b1;
        vis_writes++;
      end
      // A node rewritten in place: keys whose walk reads bank k after this
      // cycle see the new version, i.e. slots after cycle - (2 + 3k).
      if (op.visible && op.bank < LEVELS && inplace_set != null) begin
        vrf_hist[inplace_vidx].push_back(
            '{cycle: cycle - VRF_STAGE_CYCLES - NODE_STAGE_CYCLES * op.bank, rs: inplace_set});
        inplace_set = null;
        inplace_writes++;
      end
      if (op.bank == BANK_VRF && vrf_pending.exists(op.addr)) begin
        vrf_hist[op.addr].push_back('{cycle: cycle, rs: vrf_pending[op.addr]});
      end
    end else begin
      rd.cycle  = cycle + UPD_RD_LAT;
      rd.data   = model.image[op.bank].exists(op.addr) ? model.image[op.bank][op.addr] : '0;
      rd.corr   = model.faulty(op.bank, op.addr, uncorr) && !uncorr;
      rd.uncorr = model.faulty(op.bank, op.addr, uncorr) && uncorr;
      if (rd.corr || rd.uncorr) begin
        if (upd_evt_pending[op.bank].exists(op.addr)) upd_evt_pending[op.bank][op.addr]++;
        else upd_evt_pending[op.bank][op.addr] = 1;
      end
      model.count_read(op.bank, op.addr);
      rd_expect[op.bank].push_back(rd);
    end
  endfunction

  function automatic void drive_ports();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      upd_op_t op;
      bit      valid;
      valid = upd_q[b].size() != 0;
      op = valid ? upd_q[b][0] : '{bank: b, addr: 0, data: '0, write: 1'b0, visible: 1'b0};
      if (b == BANK_VRF) begin
        vrf_req.valid <= valid;
        vrf_req.write <= op.write;
        vrf_req.visible <= op.visible;
        vrf_req.addr <= (VRF_W + 1)'(op.addr);
        vrf_req.data <= ilx_vrf_entry_t'(op.data);
      end else if (b == BANK_RESULT) begin
        result_req.valid <= valid;
        result_req.write <= op.write;
        result_req.addr  <= RESULT_PTR_W'(op.addr);
        result_req.data  <= ilx_result_word_t'(op.data);
        result_req.ctx   <= upd_ctx(b, op.addr);
      end else begin
        node_req[b].valid <= valid;
        node_req[b].write <= op.write;
        node_req[b].visible <= op.visible;
        node_req[b].addr <= NODE_PTR_W'(op.addr);
        node_req[b].data <= ilx_node_t'(op.data);
        node_req[b].ctx <= upd_ctx(b, op.addr);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  function automatic logic [PREFIX_W-1:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic ilx_slot_t make_slot(output slot_rec_t rec);
    ilx_slot_t                  new_slot;
    int unsigned                pick;
    int unsigned                vrf;
    bit                         af;
    route_set                   rs;
    logic        [PREFIX_W-1:0] key;
    new_slot = '0;
    rec = '{kind: SLOT_EMPTY, vidx: 0, vrf_ok: 1'b0, key: '0, tag: '0, epoch: '0};
    if (mode != MODE_TRAFFIC || live_sets.size() == 0 || !init_done) return new_slot;
    pick = $urandom_range(99);
    if (pick < empty_pct) return new_slot;
    pick = $urandom_range(live_sets.size() - 1);
    rs   = live_sets[pick];
    vrf  = live_vidx[pick] / 2;
    af   = live_vidx[pick][0];
    if (VRF_COUNT < 4096 && $urandom_range(99) < bad_vrf_pct) vrf = $urandom_range(4095, VRF_COUNT);
    // Keys near routes: inside a random route, with a bit flipped now and then.
    key = random64();
    if (rs.routes.size() != 0 && $urandom_range(9) < 8) begin
      route_t route;
      route = rs.routes[$urandom_range(rs.routes.size()-1)];
      key   = route.prefix | (key & ~len_mask(route.len));
      if ($urandom_range(4) == 0) key[PREFIX_W-1-$urandom_range(route.len-1)] ^= 1'b1;
    end
    new_slot.key.vrf = VRF_W'(vrf);
    new_slot.key.af = af;
    new_slot.key.dst = {key, random64()};
    new_slot.key.src = random64();
    new_slot.key.sport = 16'($urandom());
    new_slot.epoch = 8'($urandom());
    rec.vidx = vrf_index(vrf, af);
    rec.vrf_ok = vrf < VRF_COUNT;
    rec.key = key;
    rec.epoch = new_slot.epoch;
    if (cycle + 1 >= probe_done_cycle && $urandom_range(99) < probe_pct) begin
      new_slot.kind = SLOT_PROBE;
      new_slot.key.dst[ADDR_W-PREFIX_W-1:0] = '0;
      new_slot.last_level =
          LEVEL_W'(($urandom_range(3) == 0) ? $urandom_range(LEVELS - 1) : LEVELS - 1);
      rec.kind = SLOT_PROBE;
      probes_sent++;
    end else begin
      new_slot.kind = SLOT_KEY;
      new_slot.key.tag = next_tag;
      rec.kind = SLOT_KEY;
      rec.tag = next_tag;
      next_tag++;
      keys_sent++;
    end
    return new_slot;
  endfunction

  function automatic void expect_probe(ilx_slot_t probe_slot, slot_rec_t rec, int unsigned at);
    ilx_probe_rsp_t rsps  [$];
    int unsigned    cycles[$];
    model.probe(rec.vrf_ok, rec.vidx, probe_slot.key.af, probe_slot.key.dst[ADDR_W-1-:PREFIX_W],
                probe_slot.last_level, rsps, cycles);
    foreach (rsps[i]) probe_expect[at+cycles[i]] = rsps[i];
    probe_done_cycle = at + cycles[cycles.size()-1] + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the cycle just ended
  // ---------------------------------------------------------------------------
  function automatic void check_result();
    slot_rec_t rec;
    bit        key_due;
    route_set  rs;
    expect_t   want;
    key_due = slot_log.exists(cycle - PIPE_LAT) && slot_log[cycle-PIPE_LAT].kind == SLOT_KEY;
    if (!key_due) begin
      if (res.valid) check(1'b0, "result without a key slot");
      return;
    end
    rec  = slot_log[cycle-PIPE_LAT];
    rs   = version_at(rec.vidx, cycle - PIPE_LAT);
    want = model.lookup(rs, rec.vrf_ok, rec.vidx, rec.key);
    results_checked++;
    check(
        res.valid && res.tag == rec.tag && res.epoch == rec.epoch && res.route_hit == want.hit &&
              res.next_hop == want.nh && 32'(res.route_len) == want.len &&
              res.lpm_ecc == want.ecc && res.bad_vrf == want.bad_vrf,
        $sformatf(
        "key tag %0h vidx %0d key %h: got v%0d hit %0d nh %0h len %0d ecc %0d bad %0d, want hit %0d nh %0h len %0d ecc %0d bad %0d",
        rec.tag,
        rec.vidx,
        rec.key,
        res.valid,
        res.route_hit,
        res.next_hop,
        res.route_len,
        res.lpm_ecc,
        res.bad_vrf,
        want.hit,
        want.nh,
        want.len,
        want.ecc,
        want.bad_vrf
        ));
  endfunction

  function automatic void check_retire();
    bit due;
    due = slot_log.exists(cycle - (PIPE_LAT - 2)) && slot_log[cycle-(PIPE_LAT-2)].kind == SLOT_KEY;
    if (due || retire_valid) begin
      check(retire_valid == due && (!due || retire_tag == slot_log[cycle-(PIPE_LAT-2)].epoch[0]),
            "retire timing or tag");
    end
  endfunction

  function automatic void check_probe();
    ilx_probe_rsp_t want;
    bit             ok;
    if (!probe_expect.exists(cycle)) begin
      if (probe_rsp.valid) check(1'b0, "probe return not expected");
      return;
    end
    want = probe_expect[cycle];
    probe_expect.delete(cycle);
    probe_returns++;
    ok = probe_rsp.valid && probe_rsp.is_vrf == want.is_vrf && probe_rsp.last == want.last &&
        probe_rsp.ecc_corr == want.ecc_corr && probe_rsp.ecc_uncorr == want.ecc_uncorr;
    if (want.is_vrf) begin
      ok &= want.ecc_uncorr || probe_rsp.vrf_entry == want.vrf_entry;
    end else begin
      ok &= probe_rsp.level == want.level && probe_rsp.addr == want.addr &&
          (want.ecc_uncorr || probe_rsp.node == want.node);
    end
    check(ok, $sformatf(
          "probe return vrf %0d level %0d last %0d (want vrf %0d level %0d last %0d)",
          probe_rsp.is_vrf,
          probe_rsp.level,
          probe_rsp.last,
          want.is_vrf,
          want.level,
          want.last
          ));
  endfunction

  function automatic void check_rsp();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bit    valid;
      word_t data;
      bit    corr;
      bit    uncorr;
      bit    due;
      rsp_of(b, valid, data, corr, uncorr);
      due = rd_expect[b].size() != 0 && rd_expect[b][0].cycle == cycle;
      if (!due) begin
        if (valid) check(1'b0, $sformatf("bank %0d read response not expected", b));
        continue;
      end
      upd_reads_checked++;
      check(
          valid && corr == rd_expect[b][0].corr && uncorr == rd_expect[b][0].uncorr &&
                (uncorr || data == rd_expect[b][0].data),
          $sformatf("bank %0d read response data or flags", b));
      void'(rd_expect[b].pop_front());
    end
  endfunction

  function automatic void check_ecc();
    for (int unsigned i = 0; i < NUM_LPM_ECC; i++) begin
      int unsigned bank;
      bit          uncorr;
      if (!ecc_evt[i].valid) continue;
      bank = (i == 0) ? BANK_VRF : (i == NUM_LPM_ECC - 1) ? BANK_RESULT : i - 1;
      events_seen++;
      check(32'(ecc_evt[i].ram_id) == bank_ram_id(bank
            ) && ecc_evt[i].syndrome != '0 && model.faulty(bank, 32'(ecc_evt[i].addr), uncorr
            ) && uncorr == ecc_evt[i].uncorr, $sformatf(
            "ECC event source %0d ram %0d addr %0d uncorr %0d",
            i,
            ecc_evt[i].ram_id,
            ecc_evt[i].addr,
            ecc_evt[i].uncorr
            ));
      if (evt_seen[bank].exists(32'(ecc_evt[i].addr))) evt_seen[bank][32'(ecc_evt[i].addr)]++;
      else evt_seen[bank][32'(ecc_evt[i].addr)] = 1;
      check_ecc_ctx(bank, ecc_evt[i]);
    end
  endfunction

  // The event names the table of its read: VRF entries by their address
  // {vrf, af}; node and result words by the key's or probe's table, or by the
  // context of the update request that read them.
  function automatic void check_ecc_ctx(int unsigned bank, ilx_ecc_evt_t evt);
    ilx_route_ctx_t owner;
    ilx_route_ctx_t from_upd;
    int unsigned    addr;
    bit             owned;
    bit             upd_due;
    addr = 32'(evt.addr);
    if (bank == BANK_VRF) begin
      check(evt.ctx_valid && 32'(evt.ctx.vrf) == (addr >> 1) && evt.ctx.af == addr[0], $sformatf(
            "VRF ECC event at %0d names table valid %0d vrf %0d af %0d",
            addr,
            evt.ctx_valid,
            evt.ctx.vrf,
            evt.ctx.af
            ));
      if (upd_evt_pending[bank].exists(addr) && upd_evt_pending[bank][addr] != 0) begin
        upd_evt_pending[bank][addr]--;  // lookup or update read: the same context
      end
      return;
    end
    owned = owner_ctx(bank, addr, owner);
    from_upd = upd_ctx(bank, addr);
    upd_due = upd_evt_pending[bank].exists(addr) && upd_evt_pending[bank][addr] != 0;
    if (owned && evt.ctx == owner) begin
      ctx_lookup_events++;
    end else if (upd_due && evt.ctx == from_upd) begin
      upd_evt_pending[bank][addr]--;
      ctx_upd_events++;
    end else begin
      check(1'b0, $sformatf(
            "bank %0d word %0d ECC event names vrf %0d af %0d (owner %0d: %0d/%0d, update %0d: %0d/%0d)",
            bank,
            addr,
            evt.ctx.vrf,
            evt.ctx.af,
            owned,
            owner.vrf,
            owner.af,
            upd_due,
            from_upd.vrf,
            from_upd.af
            ));
      return;
    end
    check(evt.ctx_valid, $sformatf("bank %0d ECC event without table valid", bank));
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle driver and monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    ilx_slot_t next_slot;
    slot_rec_t rec;
    bit        vis;
    cycle++;
    if (rst_ni) begin
      check_result();
      check_retire();
      check_probe();
      check_rsp();
      check_ecc();
      vis = 1'b0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (port_acked(b)) begin
          if (!port_valid(b) || upd_q[b].size() == 0) check(1'b0, "ack without a request");
          else perform(upd_q[b].pop_front(), vis);
        end
      end
      if (vis || vis_done) check(vis_done == vis, "visible write report");
      // Read back written words now and then.
      if ($urandom_range(99) < read_pct) begin
        int unsigned b;
        b = $urandom_range(NUM_BANKS - 1);
        if (written[b].size() != 0 && upd_q[b].size() < 4) begin
          queue_read(b, written[b][$urandom_range(written[b].size()-1)]);
        end
      end
      next_slot = make_slot(rec);
      if (next_slot.kind == SLOT_PROBE) expect_probe(next_slot, rec, cycle + 1);
      slot_log[cycle+1] = rec;
      if (slot_log.exists(cycle - PIPE_LAT - 4)) slot_log.delete(cycle - PIPE_LAT - 4);
      slot <= next_slot;
      drive_ports();
    end else begin
      slot <= '0;
      vrf_req <= '0;
      result_req <= '0;
      for (int k = 0; k < LEVELS; k++) node_req[k] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    mode = MODE_IDLE;
    while (!ports_idle()) @(posedge clk);
    wait_cycles(PIPE_LAT + MAX_PROBE_SPAN + 8);
  endtask

  // Reset, then count the sweep: exactly 2 x VRF_COUNT cycles with empty slots.
  task automatic reset_and_init();
    int unsigned sweep_cycles;
    @(negedge clk);
    rst_ni = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_ni = 1'b1;
    // Everything in flight is gone.
    slot_log.delete();
    probe_expect.delete();
    probe_done_cycle = 0;
    foreach (upd_q[b]) upd_q[b].delete();
    foreach (rd_expect[b]) rd_expect[b].delete();
    sweep_cycles = 0;
    while (!init_done) begin
      @(negedge clk);  // after the edge's updates
      sweep_cycles++;
    end
    check(sweep_cycles == 2 * VRF_COUNT, $sformatf("init sweep took %0d cycles", sweep_cycles));
    for (int unsigned v = 0; v < 2 * VRF_COUNT; v++) begin
      model.image[BANK_VRF][v] = '0;
      vrf_hist[v].delete();
      vrf_hist[v].push_back('{cycle: cycle, rs: null});
    end
    foreach (written[b]) written[b].delete();
    for (int unsigned v = 0; v < 2 * VRF_COUNT; v++) written[BANK_VRF].push_back(v);
  endtask

  function automatic route_set random_set(bit af, int unsigned count, bit with_default);
    route_set    rs;
    int unsigned max_len;
    rs = new(next_set_id++, af);
    max_len = af ? PREFIX_W : 32;
    rs.default_valid = with_default;
    rs.default_nh = NH_W'($urandom());
    for (int unsigned n = 0; rs.routes.size() < count && n < 20 * count; n++) begin
      logic        [PREFIX_W-1:0] prefix;
      int unsigned                len;
      int unsigned                shape;
      shape = $urandom_range(99);
      if (shape < 10) len = STRIDE * $urandom_range(max_len / STRIDE, 1);  // stride boundary
      else if (shape < 20) len = max_len - $urandom_range(3);  // deepest level
      else if (shape < 30) len = $urandom_range(8, 1);
      else len = $urandom_range(max_len, 8);
      prefix = random64();
      if (!af) prefix[31:0] = '0;
      // Cluster: extend or cut an existing route.
      if (rs.routes.size() != 0 && $urandom_range(9) < 7) begin
        route_t base;
        base   = rs.routes[$urandom_range(rs.routes.size()-1)];
        prefix = (base.prefix & len_mask(base.len)) | (prefix & ~len_mask(base.len));
      end
      rs.add(prefix, len, NH_W'($urandom()));
    end
    return rs;
  endfunction

  // Lays out sets, writes their words, then makes them visible.
  task automatic load_sets(route_set sets[$], int unsigned vidx[$], bit wait_quiet);
    model.build_ops.delete();
    foreach (sets[i]) model.build(sets[i]);
    foreach (model.build_ops[i]) queue_op(model.build_ops[i]);
    while (!ports_idle()) @(posedge clk);
    foreach (sets[i]) queue_vrf_write(vidx[i], sets[i]);
    while (!ports_idle()) @(posedge clk);
    if (wait_quiet) wait_cycles(4);
  endtask

  route_set base_sets[$];
  int unsigned base_vidx[$];

  task automatic build_base_tables();
    int unsigned scale;
    scale = SMOKE ? 1 : 2;
    base_sets.delete();
    base_vidx.delete();
    base_sets.push_back(random_set(1'b0, 60 * scale, 1'b0));
    base_vidx.push_back(vrf_index(0, 1'b0));
    base_sets.push_back(random_set(1'b1, 40 * scale, 1'b0));
    base_vidx.push_back(vrf_index(0, 1'b1));
    base_sets.push_back(random_set(1'b0, 20, 1'b1));
    base_vidx.push_back(vrf_index(1, 1'b0));
    base_sets.push_back(random_set(1'b1, 20, 1'b1));
    base_vidx.push_back(vrf_index(5, 1'b1));
    base_sets.push_back(random_set(1'b0, 10, 1'b0));
    base_vidx.push_back(vrf_index(VRF_COUNT - 1, 1'b0));
    base_sets.push_back(random_set(1'b1, 0, 1'b1));  // default only, no trie
    base_vidx.push_back(vrf_index(2, 1'b1));
    base_sets.push_back(random_set(1'b0, 0, 1'b0));  // written empty
    base_vidx.push_back(vrf_index(3, 1'b0));
    model.reset_alloc();
    load_sets(base_sets, base_vidx, 1'b1);
    live_sets = base_sets;
    live_vidx = base_vidx;
    // A never-written VRF (empty after the sweep) gets keys too.
    live_sets.push_back(random_set(1'b1, 0, 1'b0));
    live_vidx.push_back(vrf_index(4, 1'b1));
  endtask

  task automatic run_keys(int unsigned count);
    int unsigned start;
    start = keys_sent;
    mode  = MODE_TRAFFIC;
    while (keys_sent - start < count) @(posedge clk);
  endtask

  // New versions of the first tables built in free memory under traffic, then
  // switched by visible VRF writes.
  task automatic switch_tables();
    route_set    next_sets[$];
    int unsigned next_vidx[$];
    for (int i = 0; i < 4; i++) begin
      route_set rs;
      route_set extra;
      rs = base_sets[i].copy(next_set_id++);
      // Drop a quarter of the routes, add new ones, flip a default.
      for (int n = rs.routes.size() - 1; n >= 0; n--)
      if ($urandom_range(3) == 0) rs.routes.delete(n);
      extra = random_set(rs.af, 15, 1'b0);
      foreach (extra.routes[r])
      rs.add(extra.routes[r].prefix, extra.routes[r].len, extra.routes[r].nh);
      rs.default_valid = !rs.default_valid;
      next_sets.push_back(rs);
      next_vidx.push_back(base_vidx[i]);
    end
    load_sets(next_sets, next_vidx, 1'b0);
    foreach (next_sets[i]) begin
      live_sets[i] = next_sets[i];
      base_sets[i] = next_sets[i];
    end
  endtask

  // Routes added to or removed from one node under traffic: a new result
  // array, then the node word rewritten in place by a visible write.
  task automatic inplace_updates(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned                pick;
      route_set                   rs;
      int unsigned                level;
      logic        [PREFIX_W-1:0] path;
      int unsigned                max_len;
      int unsigned                addr;
      upd_op_t                    op;
      pick = $urandom_range(1);
      rs = base_sets[pick].copy(next_set_id++);
      max_len = rs.af ? PREFIX_W : 32;
      // A random node of the trie.
      do
      level = $urandom_range(rs.af ? LEVELS - 1 : V4_LEVELS - 1);
      while (rs.node_at[level].num() == 0);
      void'(rs.node_at[level].first(path));
      for (int unsigned skip = $urandom_range(rs.node_at[level].num() - 1); skip > 0; skip--) begin
        void'(rs.node_at[level].next(path));
      end
      addr = rs.node_at[level][path];
      if ($urandom_range(1) == 0) begin
        int unsigned len;
        len = STRIDE * level + $urandom_range(STRIDE, 1);
        if (len > max_len) len = max_len;
        rs.add(path | (random64() & ~len_mask(STRIDE * level)), len, NH_W'($urandom()));
      end else begin
        for (int i = 0; i < rs.routes.size(); i++) begin
          if (rs.routes[i].len > STRIDE * level && rs.routes[i].len <= STRIDE * level + STRIDE &&
              prefix_match(
                  rs.routes[i].prefix, path, STRIDE * level
              )) begin
            rs.routes.delete(i);
            rs.route_word.delete(i);
            break;
          end
        end
      end
      model.build_ops.delete();
      while (rs.route_word.size() < rs.routes.size()) rs.route_word.push_back(0);
      op.data = model.relayout_node(rs, level, path);
      foreach (model.build_ops[i]) queue_op(model.build_ops[i]);
      while (!ports_idle()) @(posedge clk);
      op.bank = level;
      op.addr = addr;
      op.write = 1'b1;
      op.visible = 1'b1;
      inplace_set = rs;
      inplace_vidx = base_vidx[pick];
      queue_op(op);
      while (!ports_idle()) @(posedge clk);
      base_sets[pick] = rs;
      live_sets[pick] = rs;
      wait_cycles(PIPE_LAT + 4);  // one rewrite per key walk
    end
  endtask

  // Wrapper path of the macro-based RAM whose path contains `name`.
  function automatic string ram_path(string name);
    ilx_sram_fault_pkg::path_list_t all;
    all = ilx_sram_fault_pkg::ram_paths();
    foreach (all[i]) if (ilx_sram_fault_pkg::find_text(all[i], name, 0) >= 0) return all[i];
    check(1'b0, $sformatf("no macro-based RAM at %s", name));
    return "";
  endfunction

  // Flip bits through the macro models: single-bit in one word per bank kind,
  // double-bit in others; keys, probes and reads then see them.
  task automatic inject_faults();
    string       path;
    route_set    rs4;
    route_set    rs6;
    int unsigned addr;
    rs4  = base_sets[0];
    rs6  = base_sets[1];
    // VRF: single in VRF 1 v4, double in VRF 2 v6.
    path = ram_path("dut.u_vrf.u_bank");
    if (path != "") begin
      ilx_sram_fault_pkg::flip(path, vrf_index(1, 1'b0), 3);
      model.fault[BANK_VRF][vrf_index(1, 1'b0)] = 1'b0;
      // VRF 2 v6 holds a default only: the default must not survive.
      ilx_sram_fault_pkg::flip(path, vrf_index(2, 1'b1), 0);
      ilx_sram_fault_pkg::flip(path, vrf_index(2, 1'b1), VRF_DATA_W + 1);
      model.fault[BANK_VRF][vrf_index(2, 1'b1)] = 1'b1;
    end
    // Nodes: root of the v4 table single, a level-2 node of the v6 table
    // double, a level-1 node of the v4 table double.
    for (int k = 0; k < 3; k++) begin
      route_set rs;
      logic [PREFIX_W-1:0] node_path;
      int unsigned level;
      level = k;
      rs = (k == 2) ? rs6 : rs4;
      if (rs.node_at[level].num() == 0) continue;
      void'(rs.node_at[level].first(node_path));
      addr = rs.node_at[level][node_path];
      path = ram_path($sformatf("dut.g_node[%0d].u_node.u_bank", level));
      if (path == "") continue;
      ilx_sram_fault_pkg::flip(path, addr, 7 + k);
      if (k != 0) ilx_sram_fault_pkg::flip(path, addr, 100 + k);
      model.fault[level][addr] = (k != 0);
    end
    // Results: single in one v4 route's word, double in one v6 route's word.
    path = ram_path("dut.u_result.u_bank");
    if (path != "" && rs4.routes.size() > 1 && rs6.routes.size() > 1) begin
      addr = rs4.route_word[0];
      ilx_sram_fault_pkg::flip(path, addr, 11);
      model.fault[BANK_RESULT][addr] = 1'b0;
      addr = rs6.route_word[rs6.routes.size()-1];
      if (!model.fault[BANK_RESULT].exists(addr)) begin
        ilx_sram_fault_pkg::flip(path, addr, 20);
        ilx_sram_fault_pkg::flip(path, addr, 61);
        model.fault[BANK_RESULT][addr] = 1'b1;
      end
    end
    wait_cycles(2);  // flips land at the models' next edge
    // Update reads of every faulty word.
    foreach (model.fault[b]) begin
      int unsigned a;
      if (model.fault[b].first(a)) do queue_read(b, a); while (model.fault[b].next(a));
    end
  endtask

  // Every faulty word read as many times as keys, probes and reads reached it.
  task automatic check_fault_events();
    foreach (model.fault[b]) begin
      int unsigned a;
      if (model.fault[b].first(a))
        do begin
          int unsigned want;
          int unsigned got;
          want = model.evt_expect[b].exists(a) ? model.evt_expect[b][a] : 0;
          got  = evt_seen[b].exists(a) ? evt_seen[b][a] : 0;
          check(want == got && want != 0, $sformatf(
                "bank %0d word %0d: %0d ECC events, want %0d", b, a, got, want));
        end while (model.fault[b].next(
            a
        ));
    end
  endtask

  // Rewrite the faulty words from the image (a write re-encodes the word).
  task automatic repair_faults();
    foreach (model.fault[b]) begin
      int unsigned a;
      if (model.fault[b].first(a))
        do begin
          upd_op_t op;
          op = '{bank: b, addr: a, data: model.image[b][a], write: 1'b1, visible: 1'b0};
          queue_op(op);
        end while (model.fault[b].next(
            a
        ));
    end
    while (!ports_idle()) @(posedge clk);
    wait_cycles(4);
    foreach (model.fault[b]) model.fault[b].delete();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(NODE_DEPTH, RESULT_DEPTH, VRF_COUNT);
    cycle = 0;
    passed = 0;
    failed = 0;
    next_tag = '0;
    next_set_id = 1;
    inplace_writes = 0;
    ctx_lookup_events = 0;
    ctx_upd_events = 0;
    mode = MODE_IDLE;
    empty_pct = 10;
    probe_pct = 3;
    bad_vrf_pct = 3;
    read_pct = 0;

    reset_and_init();
    build_base_tables();
    $display("tables loaded at cycle %0d (node words used per bank: %p)", cycle, model.next_free);

    // Keys with probes and update reads interleaved.
    read_pct = 20;
    run_keys(KEYS_PER_PHASE);
    // Dense keys: updates get only the slots that do not read their bank.
    empty_pct = 2;
    run_keys(KEYS_PER_PHASE / 2);
    empty_pct = 10;

    // Table switch under traffic.
    mode = MODE_TRAFFIC;
    switch_tables();
    run_keys(KEYS_PER_PHASE);
    drain();

    // Nodes rewritten in place under dense keys (probes off: their returns
    // are predicted at injection).
    probe_pct = 0;
    empty_pct = 3;
    mode = MODE_TRAFFIC;
    inplace_updates(SMOKE ? 10 : 60);
    probe_pct = 3;
    empty_pct = 10;
    drain();

    // ECC faults.
    read_pct = 0;
    inject_faults();
    run_keys(KEYS_PER_PHASE / 2);
    drain();
    check_fault_events();
    foreach (upd_evt_pending[b]) begin
      int unsigned a;
      if (upd_evt_pending[b].first(a))
        do
        check(upd_evt_pending[b][a] == 0, $sformatf(
              "bank %0d word %0d: %0d update reads without an ECC event naming their context",
              b,
              a,
              upd_evt_pending[b][a]
              ));
        while (upd_evt_pending[b].next(
            a
        ));
    end
    repair_faults();
    run_keys(KEYS_PER_PHASE / 4);

    // Reset under traffic: tables come back empty.
    wait_cycles($urandom_range(50, 10));
    reset_and_init();
    read_pct = 10;
    vrf_pending.delete();  // keys aim at the old routes; every one misses
    run_keys(KEYS_PER_PHASE / 4);
    drain();
    build_base_tables();
    run_keys(KEYS_PER_PHASE / 2);
    drain();

    check(inplace_writes == (SMOKE ? 10 : 60), "in-place node writes performed");
    check(ctx_lookup_events != 0 && ctx_upd_events != 0, $sformatf(
          "ECC context seen for %0d lookup and %0d update-read events of node and result words",
          ctx_lookup_events,
          ctx_upd_events
          ));
    $display("keys %0d, results %0d, probes %0d (returns %0d), update reads %0d", keys_sent,
             results_checked, probes_sent, probe_returns, upd_reads_checked);
    $display(
        "visible writes %0d (nodes in place %0d), ECC events %0d (node and result words: %0d of lookups, %0d of update reads)",
        vis_writes, inplace_writes, events_seen, ctx_lookup_events, ctx_upd_events);
    $display("lpm_pipe: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("lpm_pipe: timeout");
    $display("lpm_pipe: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
