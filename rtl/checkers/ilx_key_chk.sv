// Assertions for ilx_key: credits, in-flight counts, stream rules, probe slots.
`ifndef SYNTHESIS
module ilx_key_chk
  import ilx_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = DEF_OUT_CREDITS
) (
    input logic                                       clk,
    input logic                                       rst_ni,
    input logic                                       key_valid_i,
    input logic                                       key_ready_o,
    input ilx_key_t                                   key_i,
    input logic                                       commit_key_reserved_i,
    input logic                                       upd_key_probe_valid_i,
    input logic                                       key_upd_probe_ready_o,
    input ilx_probe_req_t                             upd_key_probe_i,
    input logic                                       lpm_key_retire_valid_i,
    input logic                                       top_key_credit_return_i,
    input logic           [$clog2(OUT_CREDITS+1)-1:0] credits_q,
    input logic           [$clog2(OUT_CREDITS+1)-1:0] inflight_q             [2]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // Credits stay within their range; a credit returns only for a key taken.
  a_credit_range :
  assert property (32'(credits_q) <= OUT_CREDITS);
  a_no_return_at_full :
  assert property (32'(credits_q) == OUT_CREDITS |-> !top_key_credit_return_i);
  // No key is accepted in a reserved update cycle.
  a_reserved_no_ready :
  assert property (commit_key_reserved_i |-> !key_ready_o);
  // Keys in flight never exceed the credits in use.
  a_inflight_bound :
  assert property (32'(inflight_q[0]) + 32'(inflight_q[1]) <= OUT_CREDITS - 32'(credits_q));
  a_retire_has_key :
  assert property (lpm_key_retire_valid_i |-> (inflight_q[0] + inflight_q[1]) != 0);
  // The probe requester holds its request stable until it is taken.
  a_probe_hold :
  assert property (
      upd_key_probe_valid_i && !key_upd_probe_ready_o |=>
      upd_key_probe_valid_i && $stable(
      upd_key_probe_i
  ));
  // Key stream input rule (the source must hold valid and data until ready).
  m_key_hold :
  assert property (key_valid_i && !key_ready_o |=> key_valid_i && $stable(key_i));
endmodule

bind ilx_key ilx_key_chk #(
    .OUT_CREDITS(OUT_CREDITS)
) u_ilx_key_chk (
    .clk                    (clk),
    .rst_ni                 (rst_ni),
    .key_valid_i            (key_valid_i),
    .key_ready_o            (key_ready_o),
    .key_i                  (key_i),
    .commit_key_reserved_i  (commit_key_reserved_i),
    .upd_key_probe_valid_i  (upd_key_probe_valid_i),
    .key_upd_probe_ready_o  (key_upd_probe_ready_o),
    .upd_key_probe_i        (upd_key_probe_i),
    .lpm_key_retire_valid_i (lpm_key_retire_valid_i),
    .top_key_credit_return_i(top_key_credit_return_i),
    .credits_q              (credits_q),
    .inflight_q             (inflight_q)
);
`endif
