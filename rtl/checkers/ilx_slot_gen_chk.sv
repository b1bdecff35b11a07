// Assertions for ilx_slot_gen: phase low in reset, one-cycle phase pulses at the own-counter
// period, reservation spacing, reserved cycles only after a phase with work and enable.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_slot_gen_chk
  import ilx_pkg::*;
(
    input logic                    clk,
    input logic                    rst_ni,
    input logic                    enable_i,
    input logic [SLOT_RATIO_W-1:0] slot_ratio,        // clamped
    input logic                    phase_ext_i,
    input logic                    phase_i,
    input logic                    update_pending_i,
    input logic                    slot_phase_o,
    input logic                    reserved_o
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned GAP_W = SLOT_RATIO_W + 1;

  a_ratio_clamped :
  assert property (slot_ratio >= SLOT_RATIO_W'(MIN_SLOT_RATIO) &&
                   slot_ratio <= SLOT_RATIO_W'(MAX_SLOT_RATIO));

  // A reserved cycle follows a phase of the selected source, with work and enable.
  a_reserved_own_phase :
  assert property (reserved_o && !$past(phase_ext_i) |-> $past(slot_phase_o));
  a_reserved_ext_phase :
  assert property (reserved_o && $past(phase_ext_i) |-> $past(phase_i));
  a_reserved_needs_work :
  assert property (reserved_o |-> $past(update_pending_i && enable_i));
  // Every own-counter phase with work and enable reserves the next cycle.
  a_reserved_taken :
  assert property (slot_phase_o && !phase_ext_i && update_pending_i && enable_i |=> reserved_o);

  // The phase output is cleared at every clock edge in reset (it feeds another block's
  // flop, so it has no asynchronous reset): low in any cycle after an edge in reset.
  // Checked from the second edge, when the first sample of rst_ni is known.
  bit   clock_seen;
  logic reset_at_edge_q;
  initial clock_seen = 1'b0;
  always @(posedge clk) begin
    clock_seen <= 1'b1;
    reset_at_edge_q <= !rst_ni;
  end

  a_phase_low_in_reset :
  assert property (disable iff (!clock_seen) reset_at_edge_q |-> !slot_phase_o);

  // Own counter: the counter reloads in the first cycle out of reset, which is no phase,
  // and at each phase; each period equals the clamped ratio seen at the reload.
  logic             out_of_reset_q;
  logic             phase_reload;
  logic [GAP_W-1:0] phase_gap_q;
  logic [GAP_W-1:0] phase_period_q;
  logic             phase_seen_q;
  assign phase_reload = slot_phase_o || !out_of_reset_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      phase_gap_q    <= '0;
      phase_period_q <= '0;
      phase_seen_q   <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (phase_reload) begin
        phase_gap_q    <= GAP_W'(1);
        phase_period_q <= GAP_W'(slot_ratio);
        phase_seen_q   <= 1'b1;
      end else begin
        phase_gap_q <= phase_gap_q + 1'b1;
      end
    end
  end

  a_phase_not_first_cycle :
  assert property (!out_of_reset_q |-> !slot_phase_o);
  a_phase_one_cycle :
  assert property (slot_phase_o |=> !slot_phase_o);
  a_phase_period :
  assert property (slot_phase_o && phase_seen_q |-> phase_gap_q == phase_period_q);
  a_phase_not_late :
  assert property (phase_seen_q |-> phase_gap_q <= phase_period_q);

  // Own counter: at most one reserved cycle in any SLOT_RATIO window. Two reservations
  // are whole periods apart, each at least the smallest ratio seen from the cycle
  // before the first of them (its reload).
  logic [SLOT_RATIO_W-1:0] ratio_q;
  logic                    phase_ext_q;
  logic [       GAP_W-1:0] resv_gap_q;
  logic [       GAP_W-1:0] resv_min_ratio_q;
  logic                    resv_own_q;  // last reservation and every cycle since in own mode
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q          <= SLOT_RATIO_W'(MAX_SLOT_RATIO);
      phase_ext_q      <= 1'b0;
      resv_gap_q       <= '0;
      resv_min_ratio_q <= '0;
      resv_own_q       <= 1'b0;
    end else begin
      ratio_q     <= slot_ratio;
      phase_ext_q <= phase_ext_i;
      if (reserved_o) begin
        resv_gap_q       <= GAP_W'(1);
        resv_min_ratio_q <= GAP_W'((slot_ratio < ratio_q) ? slot_ratio : ratio_q);
        resv_own_q       <= !phase_ext_i && !phase_ext_q;
      end else begin
        if (resv_gap_q != '1) resv_gap_q <= resv_gap_q + 1'b1;
        if (GAP_W'(slot_ratio) < resv_min_ratio_q) resv_min_ratio_q <= GAP_W'(slot_ratio);
        if (phase_ext_i) resv_own_q <= 1'b0;
      end
    end
  end

  a_reserved_spacing :
  assert property (reserved_o && resv_own_q && !phase_ext_q |->
                   resv_gap_q >= resv_min_ratio_q && resv_gap_q >= GAP_W'(MIN_SLOT_RATIO));
endmodule

bind ilx_slot_gen ilx_slot_gen_chk u_slot_gen_chk (.*);
`endif
