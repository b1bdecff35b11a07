// Assertions for ilx_acl_pipe: write-port handshakes, banks read only by keys
// that reach them, result alignment at PIPE_LAT.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_acl_pipe_chk
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET
) (
    // verilator lint_off UNUSEDSIGNAL
    // the checker looks at valid, kind and handshake fields only
    input logic              clk,
    input logic              rst_ni,
    input ilx_slot_t         key_pipe_slot_i,
    input ilx_acl_res_t      acl_top_res_o,
    input ilx_cut_upd_req_t  commit_acl_cut_req_i [      CUT_LEVELS],
    input logic              acl_commit_cut_ack_o [      CUT_LEVELS],
    input ilx_rule_upd_req_t commit_acl_rule_req_i[RULES_PER_BUCKET],
    input logic              acl_commit_rule_ack_o[RULES_PER_BUCKET],
    input ilx_acl_walk_t     walk_level           [    CUT_LEVELS+1]
    // verilator lint_on UNUSEDSIGNAL
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // Slot history, cleared by reset: bit i is set if the slot i + 1 cycles ago
  // was a key.
  logic [PIPE_LAT-1:0] key_hist_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) key_hist_q <= '0;
    else key_hist_q <= {key_hist_q[PIPE_LAT-2:0], key_pipe_slot_i.kind == SLOT_KEY};
  end

  // Packed views of the per-bank ports (Verilator samples unpacked array
  // elements of a bound module's ports wrongly).
  localparam int unsigned NUM_BANKS = CUT_LEVELS + RULES_PER_BUCKET;
  localparam int unsigned REQ_W = $bits(ilx_rule_upd_req_t);
  logic [ NUM_BANKS-1:0]            port_valid;
  logic [ NUM_BANKS-1:0][REQ_W-1:0] port_req;
  logic [ NUM_BANKS-1:0]            port_ack;
  logic [ NUM_BANKS-1:0]            port_read;  // a key reads the bank in this cycle
  logic [CUT_LEVELS-1:0]            level_idle;

  always_comb begin
    for (int l = 0; l < CUT_LEVELS; l++) begin
      port_valid[l] = commit_acl_cut_req_i[l].valid;
      port_req[l]   = REQ_W'(commit_acl_cut_req_i[l]);
      port_ack[l]   = acl_commit_cut_ack_o[l];
      port_read[l]  = walk_level[l].kind == WALK_CUT;
      level_idle[l] = walk_level[l].kind == WALK_IDLE;
    end
    for (int b = 0; b < RULES_PER_BUCKET; b++) begin
      port_valid[CUT_LEVELS+b] = commit_acl_rule_req_i[b].valid;
      port_req[CUT_LEVELS+b]   = REQ_W'(commit_acl_rule_req_i[b]);
      port_ack[CUT_LEVELS+b]   = acl_commit_rule_ack_o[b];
      port_read[CUT_LEVELS+b]  = walk_level[CUT_LEVELS].kind == WALK_LEAF;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    // The requester holds a write until it is acked.
    m_req_held :
    assert property (port_valid[b] && !port_ack[b] |=> port_valid[b] && $stable(port_req[b]));
    a_ack_has_req :
    assert property (port_ack[b] |-> port_valid[b]);
    // A write never takes the cycle of a key's read of that bank.
    a_ack_not_read :
    assert property (!(port_ack[b] && port_read[b]));
  end

  // Only keys walk: a slot that is no key reaches no level as a read.
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_level
    a_idle_slot :
    assert property (!key_hist_q[1+ACL_CUT_STAGE_CYCLES*l] |-> level_idle[l]);
  end

  // The last level names a bucket or ends the walk: no walk leaves it as a cut.
  a_no_cut_past_last :
  assert property (walk_level[CUT_LEVELS].kind != WALK_CUT);

  // A result appears exactly PIPE_LAT cycles after each key slot, never else.
  a_result_aligned :
  assert property (acl_top_res_o.valid == key_hist_q[PIPE_LAT-1]);
  // A result is a hit, a miss, an error, or a bad table; never two of these.
  a_result_one_kind :
  assert property (acl_top_res_o.valid |-> $onehot0(
      {acl_top_res_o.hit, acl_top_res_o.acl_ecc, acl_top_res_o.bad_acl_table}
  ));
endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_acl_pipe ilx_acl_pipe_chk #(
    .RULES_PER_BUCKET(RULES_PER_BUCKET)
) u_ilx_acl_pipe_chk (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .key_pipe_slot_i      (key_pipe_slot_i),
    .acl_top_res_o        (acl_top_res_o),
    .commit_acl_cut_req_i (commit_acl_cut_req_i),
    .acl_commit_cut_ack_o (acl_commit_cut_ack_o),
    .commit_acl_rule_req_i(commit_acl_rule_req_i),
    .acl_commit_rule_ack_o(acl_commit_rule_ack_o),
    .walk_level           (walk_level)
);
`endif
