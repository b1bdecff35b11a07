// ilx_slot_gen unit test: slot phase and reserved cycles, own counter (every ratio, changes
// at every point of a period) and phase input, enable and pending toggling, mode switches
// and resets (some asserted between clock edges), against a model of the next slot cycle.
module tb_slot_gen;
  import ilx_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                    rst_ni;
  logic                    enable;
  logic [SLOT_RATIO_W-1:0] slot_ratio;
  logic                    phase_ext;
  logic                    phase_in;
  logic                    pending;
  logic                    slot_phase;
  logic                    reserved;

  ilx_slot_gen dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .slot_ratio_i    (slot_ratio),
      .phase_ext_i     (phase_ext),
      .phase_i         (phase_in),
      .update_pending_i(pending),
      .slot_phase_o    (slot_phase),
      .reserved_o      (reserved)
  );

  localparam int unsigned MAX_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // Model: own phase cycles are a schedule of absolute cycle numbers. The counter
  // reloads in the first cycle out of reset, which is no phase (the phase flop is
  // cleared in reset), so the first phase is the clamped ratio of that cycle later
  // and each next one the clamped ratio of the current one later. A reserved cycle
  // is the cycle after a phase of the selected source in which there was work and
  // enable.
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  longint unsigned next_phase;  // absolute cycle of the next own phase
  bit in_reset;
  bit reset_at_last_edge;  // rst_ni low at the previous rising edge
  bit exp_reserved;  // for the cycle being sampled
  int unsigned errors;
  int unsigned checks;
  // cover counts
  int unsigned cov_reserved_own;
  int unsigned cov_reserved_ext;
  int unsigned cov_phase_no_work;
  int unsigned cov_ratio_below;
  int unsigned cov_ratio_above;
  int unsigned cov_change_at_phase;
  int unsigned cov_change_before_phase;
  int unsigned cov_change_after_phase;
  int unsigned cov_ext_back_to_back;
  int unsigned cov_mode_switch;
  int unsigned cov_disabled_phase;
  int unsigned cov_reset_in_phase;  // asserted while slot_phase_o was high
  int unsigned cov_reset_before_phase;  // asserted in the cycle before a phase
  int unsigned cov_reset_async;
  bit ratio_seen[1<<SLOT_RATIO_W];
  logic [SLOT_RATIO_W-1:0] ratio_last;
  bit phase_in_last;
  bit phase_ext_last;
  longint unsigned last_phase;
  int unsigned phase_count;  // own phases since the start

  function automatic int unsigned clamp_ratio(input int unsigned r);
    if (r < 16) return 16;
    if (r > 256) return 256;
    return r;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "slot_gen unit test: stopped at %0d errors", errors);
  endfunction

  // Sampled at each rising edge: inputs and outputs of the cycle that it ends.
  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      checks++;
      if (reserved !== 1'b0) fail("reserved_o high in reset");
      // the cycle that this edge ends followed an edge in reset
      if (reset_at_last_edge) begin
        checks++;
        if (slot_phase !== 1'b0) fail($sformatf("slot_phase_o %b in reset", slot_phase));
      end
      in_reset     = 1;
      exp_reserved = 0;
    end else begin
      bit model_phase;
      if (in_reset) begin
        next_phase = cycle + clamp_ratio(int'(slot_ratio));
        in_reset   = 0;
      end
      model_phase = cycle == next_phase;
      checks += 2;
      if (slot_phase !== model_phase)
        fail($sformatf(
             "slot_phase_o %b, expected %b (next phase at %0d)", slot_phase, model_phase, next_phase
             ));
      if (reserved !== exp_reserved)
        fail($sformatf(
             "reserved_o %b, expected %b (phase_ext %b)", reserved, exp_reserved, phase_ext_last));
      if (reserved && !phase_ext_last) cov_reserved_own++;
      if (reserved && phase_ext_last) cov_reserved_ext++;

      // ratio changes relative to the own phase
      if (slot_ratio != ratio_last) begin
        if (model_phase) cov_change_at_phase++;
        if (cycle + 1 == next_phase) cov_change_before_phase++;
        if (cycle == last_phase + 1) cov_change_after_phase++;
      end
      if (phase_ext != phase_ext_last) cov_mode_switch++;
      if (phase_in && phase_in_last && phase_ext) cov_ext_back_to_back++;

      if (model_phase) begin
        next_phase = cycle + clamp_ratio(int'(slot_ratio));
        last_phase = cycle;
        phase_count++;
        ratio_seen[slot_ratio] = 1;
        if (slot_ratio < 16) cov_ratio_below++;
        if (slot_ratio > 256) cov_ratio_above++;
        if (!phase_ext && !pending) cov_phase_no_work++;
        if (!phase_ext && pending && !enable) cov_disabled_phase++;
      end
      exp_reserved = (phase_ext ? phase_in : model_phase) && pending && enable;
      ratio_last = slot_ratio;
      phase_in_last = phase_in;
      phase_ext_last = phase_ext;
    end
    reset_at_last_edge = !rst_ni;
  end

  // slot_phase_o feeds a flop of another block with its own reset: it may change only at a
  // rising clock edge (never when rst_ni falls between edges) and never rises in reset.
  realtime last_rise;
  bit      clock_started;  // before the first edge the output is its initial value
  always @(posedge clk) begin
    last_rise = $realtime;
    clock_started = 1;
  end
  always @(slot_phase) begin
    if (clock_started) begin
      checks++;
      if ($realtime != last_rise)
        fail($sformatf(
             "slot_phase_o changed to %b at %0t, between clock edges (last rising edge %0t)",
             slot_phase,
             $realtime,
             last_rise
             ));
      if (slot_phase !== 1'b0 && !rst_ni)
        fail($sformatf("slot_phase_o rose to %b in reset", slot_phase));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven at the falling edge
  // ---------------------------------------------------------------------------
  int unsigned pending_pct;  // chance per cycle that pending toggles
  int unsigned enable_pct;
  int unsigned phase_pct;  // phase input: chance of a pulse per cycle
  bit          random_phase_in;

  always @(negedge clk) begin
    if ($urandom_range(99, 0) < pending_pct) pending <= !pending;
    if ($urandom_range(99, 0) < enable_pct) enable <= !enable;
    if (random_phase_in) phase_in <= $urandom_range(99, 0) < phase_pct;
  end

  task automatic cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Stop at the falling edge of the cycle before an own phase, of the phase, or of the
  // cycle after it (offset -1, 0, 1; the cycle in progress is cycle + 1), so that a
  // change driven there lands in that cycle.
  task automatic wait_phase_offset(int signed offset);
    if (offset > 0) begin
      do @(negedge clk); while (cycle + 1 != last_phase + 1);
    end else begin
      while (longint'(cycle) + 1 != longint'(next_phase) + longint'(offset)) @(negedge clk);
    end
  endtask

  task automatic do_reset(int unsigned length);
    @(negedge clk);
    rst_ni <= 1'b0;
    cycles(length);
    rst_ni <= 1'b1;
  endtask

  // Reset asserted between two rising edges (delay after the edge, 1..9 of the 10-unit
  // period) and held for length cycles; released between edges, as the synchronized
  // reset is, so that the next rising edge is the first out of reset.
  task automatic do_async_reset(int unsigned delay, int unsigned length);
    @(posedge clk);
    #(delay);
    if (slot_phase === 1'b1) cov_reset_in_phase++;
    if (cycle + 2 == next_phase) cov_reset_before_phase++;
    cov_reset_async++;
    rst_ni = 1'b0;
    cycles(length);
    rst_ni <= 1'b1;
  endtask

  initial begin
    int unsigned order[$];
    errors = 0;
    phase_count = 0;
    checks = 0;
    cycle = 0;
    in_reset = 1;
    rst_ni = 1'b1;  // falls at time 1: a reset edge whatever rst_ni's random initial value
    enable = 1'b0;
    pending = 1'b0;
    phase_ext = 1'b0;
    phase_in = 1'b0;
    slot_ratio = SLOT_RATIO_W'(DEF_SLOT_RATIO);
    ratio_last = slot_ratio;
    pending_pct = 0;
    enable_pct = 0;
    phase_pct = 0;
    random_phase_in = 0;
    #1 rst_ni = 1'b0;
    cycles(3);
    rst_ni  <= 1'b1;

    // Own counter at the default ratio: work always, then none, then enable off.
    enable  <= 1'b1;
    pending <= 1'b1;
    cycles(64 * 4);
    pending <= 1'b0;
    cycles(64 * 2);
    pending <= 1'b1;
    enable  <= 1'b0;
    cycles(64 * 2);
    enable <= 1'b1;

    // Every ratio value (0 .. 2^SLOT_RATIO_W - 1) in a shuffled order, each changed at a
    // random point of a period, with pending and enable toggling.
    for (int unsigned r = 0; r < (1 << SLOT_RATIO_W); r++) order.push_back(r);
    order.shuffle();
    pending_pct = 10;
    enable_pct  = 2;
    foreach (order[i]) begin
      int unsigned phases_before;
      slot_ratio <= SLOT_RATIO_W'(order[i]);
      phases_before = phase_count;
      // held until a reload has taken it, then up to one more period
      do @(negedge clk); while (phase_count == phases_before);
      cycles($urandom_range(clamp_ratio(order[i]), 0));
    end

    // Changes in the phase cycle, the cycle before it and the one after it.
    pending_pct = 20;
    for (int unsigned r = 0; r < 60; r++) begin
      int signed offset;
      offset = $signed($urandom_range(2, 0)) - 1;
      wait_phase_offset(offset);
      slot_ratio <= SLOT_RATIO_W'($urandom_range(300, 0));
      cycles(1);
    end

    // Phase input: random pulses at several densities, back to back, regular.
    phase_ext <= 1'b1;
    random_phase_in = 1;
    foreach (order[i]) if (i < 40) slot_ratio <= SLOT_RATIO_W'(order[i]);
    for (int unsigned d = 0; d < 4; d++) begin
      phase_pct = (d == 0) ? 2 : (d == 1) ? 20 : (d == 2) ? 60 : 100;
      cycles(2000);
    end
    random_phase_in = 0;
    phase_in <= 1'b0;
    for (int unsigned r = 0; r < 20; r++) begin
      cycles(62);
      phase_in <= 1'b1;
      cycles(1);
      phase_in <= 1'b0;
    end

    // Mode switches: own and phase input in turn, at random points.
    random_phase_in = 1;
    phase_pct = 5;
    for (int unsigned r = 0; r < 40; r++) begin
      phase_ext  <= !phase_ext;
      slot_ratio <= SLOT_RATIO_W'($urandom_range(300, 0));
      cycles($urandom_range(300, 1));
    end
    phase_ext <= 1'b0;
    random_phase_in = 0;
    phase_in <= 1'b0;

    // Reset in mid-period, in both modes.
    for (int unsigned r = 0; r < 6; r++) begin
      phase_ext <= r[0];
      random_phase_in = r[0];
      cycles($urandom_range(200, 1));
      do_reset($urandom_range(3, 1));
      cycles($urandom_range(300, 50));
    end

    // Long resets asserted between clock edges: at random points, in the cycle before a
    // phase and in the phase cycle, in both modes, with work and enable toggling.
    pending_pct = 20;
    enable_pct  = 5;
    phase_pct   = 5;
    for (int unsigned r = 0; r < 24; r++) begin
      phase_ext <= r[0];
      random_phase_in = r[0];
      slot_ratio <= SLOT_RATIO_W'($urandom_range(300, 0));
      cycles($urandom_range(300, 20));
      case (r % 3)
        1: begin
          wait_phase_offset(-2);  // the delay below lands in the cycle before the phase
        end
        2: begin
          wait_phase_offset(-1);  // ... in the phase cycle
        end
        default: ;
      endcase
      do_async_reset(r == 0 ? 10 / 3 : $urandom_range(9, 1), $urandom_range(80, 20));
      cycles($urandom_range(600, 300));
    end
    random_phase_in = 0;
    pending_pct = 0;
    enable_pct = 0;
    cycles(300);

    begin
      int unsigned missing;
      missing = 0;
      foreach (ratio_seen[r]) if (!ratio_seen[r]) missing++;
      if (missing != 0) fail($sformatf("cover: %0d ratio values never reached a reload", missing));
    end
    if (cov_reserved_own == 0) fail("cover: no reserved cycle on the own counter");
    if (cov_reserved_ext == 0) fail("cover: no reserved cycle from the phase input");
    if (cov_phase_no_work == 0) fail("cover: no own phase without work");
    if (cov_disabled_phase == 0) fail("cover: no own phase with work and enable low");
    if (cov_ratio_below == 0 || cov_ratio_above == 0) fail("cover: clamp not reached");
    if (cov_change_at_phase == 0 || cov_change_before_phase == 0 || cov_change_after_phase == 0)
      fail("cover: ratio change at, before or after a phase missing");
    if (cov_ext_back_to_back == 0) fail("cover: no back-to-back phase input pulses");
    if (cov_mode_switch == 0) fail("cover: no mode switch");
    if (cov_reset_in_phase == 0 || cov_reset_before_phase == 0)
      fail("cover: no reset asserted in a phase cycle or in the cycle before one");
    $display("INFO  cover: reserved own %0d, ext %0d; phase without work %0d, enable low %0d",
             cov_reserved_own, cov_reserved_ext, cov_phase_no_work, cov_disabled_phase);
    $display("INFO  cover: clamp below %0d, above %0d; change at/before/after phase %0d/%0d/%0d",
             cov_ratio_below, cov_ratio_above, cov_change_at_phase, cov_change_before_phase,
             cov_change_after_phase);
    $display("INFO  cover: ext back-to-back %0d, mode switches %0d", cov_ext_back_to_back,
             cov_mode_switch);
    $display("INFO  cover: resets between edges %0d, in a phase %0d, before a phase %0d",
             cov_reset_async, cov_reset_in_phase, cov_reset_before_phase);
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "slot_gen unit test failed");
    $finish;
  end
endmodule
