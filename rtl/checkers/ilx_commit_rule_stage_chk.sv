// Assertions for ilx_commit_rule_stage: write-port handshakes, head register and
// refill reads, read-port arbitration bound, and each bank's writes in push order
// against a shadow queue.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_commit_rule_stage_chk
  import ilx_pkg::*;
#(
    parameter  int unsigned BANKS = DEF_RULES_PER_BUCKET,
    parameter  int unsigned DEPTH = DEF_ACL_STAGE_DEPTH,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                                   clk,
    input logic                                   rst_ni,
    input logic      [BANKS-1:0]                  push_valid_i,
    input logic      [BANKS-1:0]                  push_ready_o,
    input ilx_rule_t                              push_data_i,
    input logic      [BANKS-1:0]                  req_valid_o,
    input logic      [BANKS-1:0][ RULE_ROW_W-1:0] req_addr_o,
    input logic      [BANKS-1:0][RULE_DATA_W-1:0] req_data_o,
    input logic      [BANKS-1:0]                  ack_i,
    input logic      [BANKS-1:0]                  done_valid_o,
    input logic      [BANKS-1:0]                  push,
    input logic      [BANKS-1:0]                  pop,
    input logic      [BANKS-1:0]                  bypass,
    input logic      [BANKS-1:0]                  rd_need,
    input logic      [BANKS-1:0]                  rd_grant,
    input logic      [BANKS-1:0]                  rd_return,
    input logic      [BANKS-1:0]                  head_loaded_q,
    input logic      [BANKS-1:0]                  head_uncorr_q,
    input logic      [CNT_W-1:0]                  count_q      [BANKS]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // The command head stages at most one write a cycle.
  m_one_push :
  assert property ($onehot0(push_valid_i));
  // One refill read a cycle, only for a bank that needs it.
  a_grant_onehot :
  assert property ($onehot0(rd_grant) && ((rd_grant & ~rd_need) == '0));
  a_grant_when_needed :
  assert property ((rd_need != '0) |-> (rd_grant != '0));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // Write port: a request holds its row and rule until acked.
    a_req_held :
    assert property (req_valid_o[b] && !ack_i[b] |=> req_valid_o[b] && $stable(
        req_addr_o[b]
    ) && $stable(
        req_data_o[b]
    ));
    m_ack_has_req :
    assert property (ack_i[b] |-> req_valid_o[b]);
    a_one_in_flight :
    assert property (req_valid_o[b] |-> !done_valid_o[b]);
    // The head register holds a rule only while the queue has one, and is
    // loaded from the push or from the RAM, never both.
    a_loaded_has_entry :
    assert property (head_loaded_q[b] |-> count_q[b] != '0);
    a_one_head_source :
    assert property (!(bypass[b] && rd_return[b]));
    a_refill_into_empty_head :
    assert property (rd_return[b] |-> !head_loaded_q[b] && count_q[b] != '0);
    a_bypass_needs_no_refill :
    assert property (bypass[b] |-> !rd_need[b]);
    // A waiting entry reaches the head register: the read port serves every
    // other bank at most once first (round robin).
    if (BANKS > 1) begin : g_refill_bound
      a_refill_bound :
      assert property (rd_need[b] && !rd_grant[b] |-> ##[1:BANKS-1] rd_grant[b]);
    end
    a_no_push_when_full :
    assert property (push[b] |-> push_ready_o[b]);
  end

  // Shadow queues: each write reaches its bank in push order with the rule
  // pushed, unless the staging RAM found it uncorrectable.
  ilx_rule_t shadow[BANKS][$];

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < int'(BANKS); b++) shadow[b].delete();
    end else begin
      for (int b = 0; b < int'(BANKS); b++) begin
        if (pop[b]) begin
          a_pop_has_shadow : assert (shadow[b].size() != 0);
          if (shadow[b].size() != 0) begin
            a_head_rule : assert (head_uncorr_q[b] || (req_data_o[b] == shadow[b][0]));
            void'(shadow[b].pop_front());
          end
        end
        if (push[b]) shadow[b].push_back(push_data_i);
      end
    end
  end
endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_commit_rule_stage ilx_commit_rule_stage_chk #(
    .BANKS(BANKS),
    .DEPTH(DEPTH)
) u_ilx_commit_rule_stage_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid_i),
    .push_ready_o (push_ready_o),
    .push_data_i  (push_data_i),
    .req_valid_o  (req_valid_o),
    .req_addr_o   (req_addr_o),
    .req_data_o   (req_data_o),
    .ack_i        (ack_i),
    .done_valid_o (done_valid_o),
    .push         (push),
    .pop          (pop),
    .bypass       (bypass),
    .rd_need      (rd_need),
    .rd_grant     (rd_grant),
    .rd_return    (rd_return),
    .head_loaded_q(head_loaded_q),
    .head_uncorr_q(head_uncorr_q),
    .count_q      (count_q)
);
`endif
