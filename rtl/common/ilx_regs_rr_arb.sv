// Round-robin arbiter: grants the first request after the last granted one;
// the pointer moves when advance_i is high.
module ilx_regs_rr_arb #(
    parameter int unsigned NUM_REQ = 3
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic [NUM_REQ-1:0] request_i,
    input  logic               advance_i,
    output logic [NUM_REQ-1:0] grant_o
);
  logic [NUM_REQ-1:0] last_grant_q;  // one-hot; reset points at the last requester
  logic [NUM_REQ-1:0] above_last;  // requesters after the last grant
  logic [NUM_REQ-1:0] request_hi;
  logic [NUM_REQ-1:0] grant_hi;
  logic [NUM_REQ-1:0] grant_lo;

  // Thermometer of positions strictly above the last grant.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NUM_REQ; i++) begin
      above_last[i] = seen;
      seen = seen | last_grant_q[i];
    end
  end

  assign request_hi = request_i & above_last;

  // Lowest set bit of each half by a prefix OR (unrolled).
  always_comb begin
    logic seen_hi;
    logic seen_lo;
    seen_hi = 1'b0;
    seen_lo = 1'b0;
    for (int i = 0; i < NUM_REQ; i++) begin
      grant_hi[i] = request_hi[i] & !seen_hi;
      grant_lo[i] = request_i[i] & !seen_lo;
      seen_hi = seen_hi | request_hi[i];
      seen_lo = seen_lo | request_i[i];
    end
  end

  assign grant_o = (|request_hi) ? grant_hi : grant_lo;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= NUM_REQ'(1) << (NUM_REQ - 1);
    end else if (advance_i && (|request_i)) begin
      last_grant_q <= grant_o;
    end
  end
endmodule
