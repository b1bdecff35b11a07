// Update slot generator shared by ilx_top (ilx_commit) and ilx_em_top: a free-running
// slot counter, its phase output, and the reserved cycle taken from the key stream.
module ilx_slot_gen
  import ilx_pkg::*;
(
    input  logic                    clk,
    // Asynchronous reset of the counter, synchronous clear of the phase flop (below).
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,            // synchronized reset
    // verilator lint_on SYNCASYNCNET
    input  logic                    enable_i,          // init done
    input  logic [SLOT_RATIO_W-1:0] slot_ratio_i,      // clamped to 16..256
    input  logic                    phase_ext_i,       // 1: slot cycles follow phase_i
    input  logic                    phase_i,           // slot cycle is the cycle after it
    input  logic                    update_pending_i,
    output logic                    slot_phase_o,      // cycle before an own slot cycle
    output logic                    reserved_o         // slot cycle with update work
);
  logic [SLOT_RATIO_W-1:0] slot_ratio;
  logic [SLOT_RATIO_W-1:0] slot_count_q;
  logic                    slot_phase_q;  // count 0, from a flop; low from the second edge in reset
  logic                    slot_phase_sel;
  logic                    reserved_q;

  always_comb begin
    slot_ratio = slot_ratio_i;
    if (slot_ratio_i < SLOT_RATIO_W'(MIN_SLOT_RATIO)) begin
      slot_ratio = SLOT_RATIO_W'(MIN_SLOT_RATIO);
    end else if (slot_ratio_i > SLOT_RATIO_W'(MAX_SLOT_RATIO)) begin
      slot_ratio = SLOT_RATIO_W'(MAX_SLOT_RATIO);
    end
  end

  // Down counter reloaded with ratio - 1 at zero: the period is exact and a new ratio
  // takes effect at the next reload. The ratio is at least 16, so a reload never lands
  // on zero and the phase flop is set only from count 1. The first cycle out of reset
  // (count 0) reloads with no phase: the phase flop saw reset at that edge.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
    end else begin
      slot_count_q <= (slot_count_q == '0) ? slot_ratio - 1'b1 : slot_count_q - 1'b1;
    end
  end

  // slot_phase_o feeds a flop of ilx_em_top, which has its own reset: no asynchronous
  // reset here, so that it changes only at clock edges; cleared at every edge in reset.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= slot_count_q == SLOT_RATIO_W'(1);
    end
  end

  assign slot_phase_sel = phase_ext_i ? phase_i : slot_phase_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= 1'b0;
    end else begin
      reserved_q <= slot_phase_sel & update_pending_i & enable_i;
    end
  end

  assign slot_phase_o = slot_phase_q;
  assign reserved_o   = reserved_q;

endmodule
