// APB master, environment (clocked agent loop, reset, init, drain) and the test base class.

class ilx_apb_master;
  virtual ilx_tb_if vif;
  bit busy;

  function new(virtual ilx_tb_if vif);
    this.vif = vif;
  endfunction

  task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit err);
    while (busy) @(posedge vif.clk);
    busy = 1;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (vif.pready !== 1'b1);
    rdata = vif.prdata;
    err   = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 0;
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit err);
    access (1'b0, addr, '0, 4'h0, data, err);
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit err, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, err);
  endtask

  // Read that must not fail.
  task rd(logic [11:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) tb_error($sformatf("APB read of %03h returned pslverr", addr));
  endtask

  task wr(logic [11:0] addr, logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) tb_error($sformatf("APB write of %03h returned pslverr", addr));
  endtask
endclass

// Hook for the allocator invariant: predicted FREE_WORDS of a pool from the route set. The
// layout model installs one in layout_model at elaboration; every environment then uses it.
virtual class ilx_layout_predictor;
  pure virtual function int unsigned free_words(int unsigned pool, ilx_ref_route model);
endclass

ilx_layout_predictor layout_model;

// Sees the ports at every clock edge at the point where the agents sample them (a process of
// its own waiting on the clock may run after the design's flops have updated).
virtual class ilx_cycle_observer;
  pure virtual function void on_cycle(virtual ilx_tb_if vif);
endclass

class ilx_env;
  virtual ilx_tb_if vif;
  ilx_cycle_observer observers[$];
  ilx_ref_route model;
  ilx_cmd_host host;
  ilx_key_source keys;
  ilx_result_sink sink;
  ilx_apb_master apb;
  ilx_scoreboard sb;
  ilx_layout_predictor layout;  // null until the layout model is installed
  ilx_mem_mon mem;  // write invariant, enabled once init is done

  longint unsigned watchdog_cycles = 400_000;
  longint unsigned n_resets;
  bit in_reset;
  bit running;
  longint unsigned first_ready;  // first cycle key_ready or cmd_tready was seen high
  bit mem_check = 1;  // run the write-invariant monitor (tests that corrupt memory clear it)

  function new(virtual ilx_tb_if vif);
    this.vif = vif;
    model = new();
    host = new(vif, model);
    keys = new(vif);
    sink = new(vif);
    apb = new(vif);
    sb = new(model, host);
    mem = mem_mon;
    layout = layout_model;
  endfunction

  // One clock edge: sample every port in a fixed order, update models, then drive.
  function void tick();
    ilx_key_t k;
    ilx_result_t r;
    tb_cycle++;
    if (first_ready == 0 && vif.rst_ni === 1'b1 && (vif.key_ready === 1'b1 || vif.cmd_tready === 1'b1))
      first_ready = tb_cycle;
    foreach (observers[i]) observers[i].on_cycle(vif);
    if (vif.rst_ni === 1'b1) begin
      host.sample_cpl();
      if (keys.sample(k)) begin
        sb.on_accept(k, epoch_t'(vif.epoch));
        mem.on_accept(epoch_t'(vif.epoch));
      end
      sb.watch_valid(vif.result_valid === 1'b1);
      if (sink.sample(r)) sb.on_result(r, epoch_t'(vif.epoch));
      host.sample_cmd();
      sb.process();
      mem.tick(epoch_t'(vif.epoch));
    end
    keys.drive();
    sink.drive();
    host.drive();
    if (tb_cycle > watchdog_cycles && running) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      tb_stop_request = 1;
    end
  endfunction

  task run_agents();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Asynchronous reset at a point inside a cycle (assert_ps after the call, random when 0),
  // held for `cycles` edges.
  task reset(int unsigned cycles = 8, int unsigned assert_ps = 0);
    n_resets++;
    #((assert_ps != 0 ? assert_ps : tb_rand(1, 2499)) * 1ps);
    vif.rst_ni <= 1'b0;
    in_reset = 1;
    #1ps;
    host.on_reset();
    sb.on_reset();
    model.reset();
    mem.enabled = 0;
    mem.reset();
    repeat (cycles) @(posedge vif.clk);
    #(tb_rand(1, 2499) * 1ps);
    vif.rst_ni <= 1'b1;
    in_reset = 0;
  endtask

  // Init is done when STATUS.init_done reads 1; key_ready and cmd_tready stay low until then
  // (a STATUS read that returned 0 bounds the init from below).
  task wait_init(int unsigned limit = 20000);
    logic [31:0] st;
    longint unsigned start = tb_cycle;
    longint unsigned t_read;
    first_ready = 0;
    do begin
      t_read = tb_cycle;
      apb.rd(REG_STATUS, st);
      if (st[0] !== 1'b1 && first_ready != 0 && first_ready <= t_read)
        tb_error($sformatf("key or command ready at cycle %0d before STATUS.init_done", first_ready
                 ));
      if (tb_cycle - start > limit) begin
        tb_error("init did not finish");
        return;
      end
    end while (st[0] !== 1'b1);
    if (tb_ports_only) return;  // the write monitor maps RAMs by their RTL paths
    if (!mem.mapped) mem.map_banks();
    mem.writes.delete();  // the init sweep
    mem.epoch_seen = epoch_t'(vif.epoch);
    mem.enabled = mem_check;
  endtask

  task start();
    // Drive a falling edge so that asynchronous resets act before the first clock,
    // whatever value the reset net started from.
    vif.rst_ni = 1'b1;
    #(1ps);
    vif.rst_ni = 1'b0;
    vif.key_valid = 1'b0;
    vif.result_ready = 1'b0;
    vif.cmd_tvalid = 1'b0;
    vif.cpl_tready = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    running = 1;
    fork
      run_agents();
    join_none
    repeat (4) @(posedge vif.clk);
    #(1000ps);
    vif.rst_ni <= 1'b1;
    wait_init();
  endtask

  // Let every key and command finish, then check that nothing is left over.
  task drain(int unsigned limit = 20000);
    longint unsigned start = tb_cycle;
    bit hold = sink.hold;
    keys.enabled = 0;
    sink.hold = 0;
    while ((keys.holding || !sb.idle() || host.outstanding != 0 || host.send_q.size() != 0)
           && tb_cycle - start < limit)
      @(posedge vif.clk);
    sink.hold = hold;
    if (!sb.idle())
      tb_error($sformatf(
               "drain: %0d keys without result, %0d results unchecked",
               sb.inflight.size(),
               sb.pending.size()
               ));
    if (host.outstanding != 0)
      tb_error($sformatf("drain: %0d commands without completion", host.outstanding));
  endtask

  // Read FREE_WORDS of every pool.
  task read_free_words(output int unsigned fw[NUM_POOLS]);
    logic [31:0] v;
    for (int p = 0; p < NUM_POOLS; p++) begin
      apb.rd(reg_free_words(p), v);
      fw[p] = v;
    end
  endtask

  // Quiescent point: every command complete, STATUS shows no route or ACL work left (a
  // flush frees the old trie by a walk after its completion), deferred frees released.
  task quiesce(int unsigned limit = 200_000);
    logic [31:0] st;
    longint unsigned start;
    host.wait_idle();
    start = tb_cycle;
    do begin
      wait_cycles(16);
      apb.rd(REG_STATUS, st);
    end while (st[2:1] != 2'b00 && tb_cycle - start < limit);
    if (st[2:1] != 2'b00)
      tb_error($sformatf("STATUS busy bits %b after %0d cycles", st[2:1], limit));
    wait_cycles(200);  // deferred frees release once the last old key retires
  endtask

  // Allocator invariant at a quiescent point: FREE_WORDS equal the layout prediction.
  task check_free_words(string where);
    int unsigned fw[NUM_POOLS];
    if (layout == null) return;
    quiesce();
    read_free_words(fw);
    for (int p = 0; p < NUM_POOLS; p++) begin
      int unsigned want = layout.free_words(p, model);
      if (fw[p] != want)
        tb_error($sformatf(
                 "%s: FREE_WORDS[%0d] = %0d, layout model predicts %0d", where, p, fw[p], want));
    end
  endtask

  // The build's parameters as the PARAM_* registers and CTRL report them after reset
  // (Ilex-LPM interface, Registers).
  task check_param_regs();
    logic [31:0] v;
    logic [31:0] want[logic [11:0]];
    want[REG_ID] = 32'h494C_5850;
    want[REG_PARAM_VRF] = TB_VRF_COUNT;
    want[REG_PARAM_NODE] = TB_NODE_DEPTH;
    want[REG_PARAM_RESULT] = TB_RESULT_DEPTH;
    want[REG_PARAM_ACL] = {
      8'(TB_OUT_CREDITS), 8'(TB_ACL_TABLES), 8'(TB_ACL_STAGE_DEPTH), 8'(TB_RULES_PER_BUCKET)
    };
    want[REG_PARAM_ACL_MEM] = {16'(TB_RULE_ROWS), 16'(TB_CUT_DEPTH)};
    foreach (want[a]) begin
      apb.rd(a, v);
      if (v !== want[a]) tb_error($sformatf("register %03h = %08h, the build has %08h", a, v, want[a]));
    end
    apb.rd(REG_CTRL, v);
    if (v[8:0] != 9'(TB_SLOT_RATIO))
      tb_error($sformatf("CTRL.SLOT_RATIO = %0d after reset, the build has %0d", v[8:0], TB_SLOT_RATIO));
  endtask

  // Blocking route helpers: issue, wait for the completion, return it.
  task insert(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
              logic [NH_W-1:0] nh, output ilx_cmd c);
    c = host.insert(vrf, af, len, prefix, nh);
    keys.gen.add_target(vrf, af, len, prefix);
    host.wait_done(c);
  endtask

  task delete(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
              output ilx_cmd c);
    c = host.delete(vrf, af, len, prefix);
    host.wait_done(c);
  endtask

  task flush(logic [VRF_W-1:0] vrf, bit af, bit default_valid, logic [NH_W-1:0] default_nh,
             output ilx_cmd c);
    c = host.flush(vrf, af, default_valid, default_nh);
    host.wait_done(c);
  endtask

  task expect_status(ilx_cmd c, ilx_status_e st);
    host.wait_done(c);
    if (c.status != st)
      tb_error($sformatf("%s: status %s, expected %s", c.describe(), c.status.name(), st.name()));
  endtask

  function void report_summary();
    tb_info($sformatf(
            "keys %0d, results %0d, checked %0d", keys.n_accepted, sb.n_results, sb.n_checked));
    tb_info($sformatf(
            "  spanning an epoch change %0d, entered in an epoch no completion carried %0d",
            sb.n_spanning,
            sb.n_unclaimed
            ));
    tb_info($sformatf(
            "  dropped by reset %0d, commands %0d, table writes seen %0d, visible %0d",
            sb.n_dropped,
            host.n_cmds_done,
            mem.n_writes,
            mem.n_visible
            ));
  endfunction
endclass

typedef class ilx_test;
ilx_test ilx_test_registry[string];

// Test base: a test is a class with a name and a run task, registered at elaboration by
// constructing one instance at package scope (see the package header).
virtual class ilx_test;
  string name;
  ilx_env env;
  longint unsigned max_cycles = 400_000;  // watchdog

  function new(string name);
    this.name = name;
    ilx_test_registry[name] = this;
  endfunction

  // Before reset: set agents' knobs that must hold from the first cycle.
  virtual function void configure();
  endfunction

  pure virtual task run();
endclass
