// slot_phase_o monitor (Ilex-LPM interface, Ports and Timing): low in reset, changes only at a
// rising clock edge, and out of reset a one-cycle pulse every SLOT_RATIO cycles of CTRL, the
// first at a fixed edge after the release.
`timescale 1ps / 1ps

module ilx_tb_mon_slot_phase
  import ilx_tb_pkg::*;
#(
    parameter int unsigned SLOT_RATIO_RESET = 64
) (
    input logic        clk,
    input logic        rst_ni,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        slot_phase
);
  // After reset slot_phase_o first rises at edge SLOT_RATIO + 2, the first edge with rst_ni
  // high being edge 1 (two are the reset synchronizer's): sampled high at the edge after.
  localparam int unsigned FIRST_PULSE = SLOT_RATIO_RESET + 2;
  // A CTRL write within this many cycles of a pulse may or may not set the period that
  // starts there (the boundary of "from the next slot cycle"); one written earlier must.
  localparam int unsigned CHANGE_WINDOW = 3;

  typedef struct {
    longint unsigned edge_n;
    int unsigned ratio;
  } ratio_write_t;

  bit armed = 0;  // from the first edge after the first reset: the state before it is random
  longint unsigned edge_n = 0;  // rising clock edges
  time last_edge = 0;
  bit phase_level = 0;  // slot_phase as last seen by the change process

  // The last reset, summed up in one line once slot_phase_o is first low after its release.
  bit reset_seen = 0;  // rst_ni has fallen; cleared at the first edge with it high
  bit tail_open = 0;  // from that edge to the first edge out of reset with slot_phase_o low
  time reset_time = 0;
  time reset_offset = 0;  // from the rising edge before it
  bit high_at_assert = 0;  // a pulse was in progress when rst_ni fell
  int unsigned reset_edges = 0;
  int unsigned high_in_reset = 0;  // edges in reset with slot_phase_o high
  int unsigned rises_in_reset = 0;  // rises between clock edges, rst_ni low or just released
  time first_rise_offset = 0;  // from the rising edge before it
  int unsigned falls_in_reset = 0;  // falls between clock edges, the same
  time first_fall_offset = 0;
  bit first_fall_at_assert = 0;  // as rst_ni fell: an asynchronous clear
  int unsigned tail_highs = 0;  // edges with slot_phase_o high from the release on (none due)

  // Period: CTRL writes not yet folded into ratio_base, the last pulse.
  ratio_write_t writes[$];
  int unsigned ratio_base = SLOT_RATIO_RESET;
  bit seen_pulse = 0;  // since the release of the last reset
  longint unsigned release_edge = 0;
  longint unsigned last_pulse = 0;
  int unsigned run_len = 0;  // consecutive edges with slot_phase_o high
  bit late_reported = 0;  // one error per missing pulse

  longint unsigned n_pulses = 0;
  longint unsigned n_periods = 0;
  int unsigned n_resets = 0;
  int unsigned n_resets_in_pulse = 0;  // rst_ni fell with slot_phase_o high

  // SLOT_RATIO values the period that starts at a pulse at edge p may have.
  function automatic void allowed_ratios(longint unsigned p, ref int unsigned ratios[$]);
    longint signed lo = longint'(p) - longint'(CHANGE_WINDOW);
    int unsigned   in_force = ratio_base;
    foreach (writes[i]) if (longint'(writes[i].edge_n) <= lo) in_force = writes[i].ratio;
    ratios = '{in_force};
    foreach (writes[i])
    if (longint'(writes[i].edge_n) > lo && writes[i].edge_n <= p + CHANGE_WINDOW)
      ratios.push_back(writes[i].ratio);
  endfunction

  function automatic bit has_ratio(int unsigned ratios[$], longint unsigned gap);
    foreach (ratios[i]) if (longint'(ratios[i]) == gap) return 1;
    return 0;
  endfunction

  function automatic string ratio_list(int unsigned ratios[$]);
    string s = $sformatf("%0d", ratios[0]);
    for (int i = 1; i < ratios.size(); i++) s = {s, $sformatf(" or %0d", ratios[i])};
    return s;
  endfunction

  function automatic void restart_period();
    writes.delete();
    ratio_base = SLOT_RATIO_RESET;  // CTRL reset value
    seen_pulse = 0;
    late_reported = 0;
  endfunction

  function automatic void on_pulse();
    n_pulses++;
    if (seen_pulse) begin
      int unsigned ratios[$];
      longint unsigned gap = edge_n - last_pulse;
      allowed_ratios(last_pulse, ratios);
      n_periods++;
      if (!has_ratio(ratios, gap))
        tb_error(
            $sformatf(
            "slot_phase_o pulses %0d cycles apart, SLOT_RATIO in force %s", gap, ratio_list(ratios)
            ));
    end else if (edge_n - release_edge != FIRST_PULSE && !late_reported) begin
      tb_error($sformatf(
               "first slot_phase_o pulse after reset rose at edge %0d, not %0d (SLOT_RATIO %0d + 2)",
               edge_n - release_edge,
               FIRST_PULSE,
               SLOT_RATIO_RESET
               ));
    end
    seen_pulse = 1;
    late_reported = 0;
    last_pulse = edge_n;
    // Writes that can no longer be at the boundary of a period become the base.
    while (writes.size() != 0 && writes[0].edge_n + CHANGE_WINDOW <= edge_n) begin
      ratio_base = writes[0].ratio;
      void'(writes.pop_front());
    end
  endfunction

  function automatic void check_overdue();
    int unsigned ratios[$];
    int unsigned longest = 0;
    if (late_reported) return;
    if (!seen_pulse) begin
      if (edge_n - release_edge > FIRST_PULSE) begin
        tb_error($sformatf(
                 "no slot_phase_o pulse by edge %0d after reset (SLOT_RATIO %0d + 2)",
                 FIRST_PULSE,
                 SLOT_RATIO_RESET
                 ));
        late_reported = 1;
      end
      return;
    end
    allowed_ratios(last_pulse, ratios);
    foreach (ratios[i]) if (ratios[i] > longest) longest = ratios[i];
    if (edge_n - last_pulse > longest) begin
      tb_error($sformatf(
               "no slot_phase_o pulse in the %0d cycles since the last one, SLOT_RATIO in force %s",
               edge_n - last_pulse,
               ratio_list(
                   ratios
               )
               ));
      late_reported = 1;
    end
  endfunction

  function automatic void report_reset();
    string what = "";
    if (rises_in_reset != 0)
      what = $sformatf(
          "rose %0d ps after a rising clock edge, not at one%s; ",
          first_rise_offset,
          rises_in_reset > 1 ? $sformatf(
              " (%0d rises)", rises_in_reset
          ) : ""
      );
    if (falls_in_reset != 0) begin
      what = {
        what, $sformatf("fell %0d ps after a rising clock edge, not at one", first_fall_offset)
      };
      if (first_fall_at_assert) what = {what, ", as rst_ni fell"};
      if (falls_in_reset > 1) what = {what, $sformatf(" (%0d falls)", falls_in_reset)};
      what = {what, "; "};
    end
    if (high_in_reset != 0)
      what = {
        what, $sformatf("high at %0d of %0d rising edges in reset; ", high_in_reset, reset_edges)
      };
    if (tail_highs != 0)
      what = {what, $sformatf("high in the first %0d cycles after its release; ", tail_highs)};
    if (what != "")
      tb_error($sformatf(
               "slot_phase_o in reset (rst_ni low at %0d ps, %0d ps after a rising edge, for %0d edges): %s",
               reset_time,
               reset_offset,
               reset_edges,
               what.substr(
                   0, what.len() - 3
               )
               ));
  endfunction

  // Sampled at the rising edge, before the flops it clocks update: the level in the cycle
  // that the edge ends, as a flop of ilx_em_top takes it.
  always @(posedge clk) begin
    edge_n++;
    last_edge = $time;
    if (reset_seen && !armed) armed = 1;
    if (armed) begin
      if (rst_ni !== 1'b1) begin
        reset_edges++;
        // A pulse launched before rst_ni fell may last to this edge.
        if (slot_phase !== 1'b0 && !(reset_edges == 1 && high_at_assert)) high_in_reset++;
        restart_period();
        run_len = 0;
      end else begin
        if (reset_seen) begin  // first edge after the release
          reset_seen = 0;
          tail_open  = 1;
          tail_highs = 0;
          restart_period();
          release_edge = edge_n;
          run_len = 0;
        end
        if (psel && penable && pready && pwrite && paddr == REG_CTRL && !pslverr)
          writes.push_back('{edge_n: edge_n, ratio: int'(pwdata[8:0])});
        if (slot_phase === 1'b1 && tail_open) begin
          tail_highs++;  // still the reset's: no pulse can be due yet
        end else if (slot_phase === 1'b1) begin
          run_len++;
          if (run_len == 1) on_pulse();
          else last_pulse = edge_n;  // a pulse held high: the counter runs from its end
        end else begin
          if (tail_open) begin
            report_reset();
            tail_open = 0;
          end else if (run_len > 1) begin
            tb_error($sformatf("slot_phase_o high for %0d cycles, not one", run_len));
          end
          run_len = 0;
          check_overdue();
        end
      end
    end
  end

  always @(negedge rst_ni) begin
    // Before the first reset the flops hold random values: any level is allowed at its first
    // edge.
    high_at_assert = armed ? phase_level : 1'b1;
    if (armed && phase_level) n_resets_in_pulse++;
    if (tail_open) begin  // reset again before the last one was summed up
      report_reset();
      tail_open = 0;
    end
    if (!reset_seen) begin
      reset_seen = 1;
      reset_time = $time;
      reset_offset = $time - last_edge;
      reset_edges = 0;
      high_in_reset = 0;
      rises_in_reset = 0;
      falls_in_reset = 0;
      tail_highs = 0;
      n_resets++;
    end
  end

  // Every change of slot_phase_o falls on a rising clock edge, at reset assertion too: it is
  // a flop's output and feeds a flop of ilx_em_top, which has its own reset. A change in reset
  // is summed up with the reset.
  always @(slot_phase) begin
    if (armed && $time != last_edge) begin
      if (rst_ni !== 1'b1 || reset_seen) begin
        if (slot_phase === 1'b1) begin
          if (rises_in_reset == 0) first_rise_offset = $time - last_edge;
          rises_in_reset++;
        end else begin
          if (falls_in_reset == 0) begin
            first_fall_offset = $time - last_edge;
            first_fall_at_assert = $time == reset_time;
          end
          falls_in_reset++;
        end
      end else begin
        tb_error($sformatf(
                 "slot_phase_o %s at %0d ps, %0d ps after a rising clock edge, not at one",
                 slot_phase === 1'b1 ? "rose" : "fell",
                 $time,
                 $time - last_edge
                 ));
      end
    end
    phase_level = slot_phase;
  end

  // End of run: what was checked; a run that saw no period checked nothing of it.
  function automatic void report();
    if (reset_seen || tail_open) report_reset();
    tb_info($sformatf(
            "slot_phase_o: %0d pulses, %0d periods checked, %0d resets (%0d inside a pulse)",
            n_pulses,
            n_periods,
            n_resets,
            n_resets_in_pulse
            ));
    if (n_periods == 0) tb_error("slot_phase_o: no period between two pulses was checked");
  endfunction
endmodule
