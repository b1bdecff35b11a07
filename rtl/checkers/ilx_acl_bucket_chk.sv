// Assertions for ilx_acl_bucket: the bank access registers hold one access per
// slot, and a rule write acked in b0 lands in the macro in b1 as acked.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_acl_bucket_chk
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
#(
    parameter  int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter  int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    localparam int unsigned RULE_AW          = $clog2(RULE_ROWS)
) (
    // verilator lint_off UNUSEDSIGNAL
    // the checker looks at the walk's kind and row only
    input logic                                     clk,
    input logic                                     rst_ni,
    input ilx_acl_walk_t                            walk_b0_i,
    input ilx_rule_upd_req_t                        commit_acl_rule_req_i[RULES_PER_BUCKET],
    input logic                                     acl_commit_rule_ack_o[RULES_PER_BUCKET],
    input logic                                     read_b1_q,
    input logic              [RULES_PER_BUCKET-1:0] write_b1_q,
    input logic              [         RULE_AW-1:0] addr_b1_q            [RULES_PER_BUCKET],
    input ilx_rule_t                                wdata_b1_q           [RULES_PER_BUCKET]
    // verilator lint_on UNUSEDSIGNAL
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // Packed views of the per-bank arrays (Verilator samples unpacked array
  // elements of a bound module's ports wrongly).
  logic [RULES_PER_BUCKET-1:0]                  port_ack;
  logic [RULES_PER_BUCKET-1:0][    RULE_AW-1:0] port_addr;
  logic [RULES_PER_BUCKET-1:0][RULE_DATA_W-1:0] port_data;
  logic [RULES_PER_BUCKET-1:0][    RULE_AW-1:0] bank_addr;
  logic [RULES_PER_BUCKET-1:0][RULE_DATA_W-1:0] bank_wdata;

  always_comb begin
    for (int b = 0; b < RULES_PER_BUCKET; b++) begin
      port_ack[b]   = acl_commit_rule_ack_o[b];
      port_addr[b]  = commit_acl_rule_req_i[b].addr[RULE_AW-1:0];
      port_data[b]  = commit_acl_rule_req_i[b].data;
      bank_addr[b]  = addr_b1_q[b];
      bank_wdata[b] = wdata_b1_q[b];
    end
  end

  // A lookup never reads the banks in the cycle a write lands.
  a_one_access :
  assert property (!(read_b1_q && (|write_b1_q)));
  a_read_leaf :
  assert property (read_b1_q == $past(walk_b0_i.kind == WALK_LEAF));
  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_bank
    // A write lands exactly one cycle after its ack, with the acked row and
    // data.
    a_write_lands_next :
    assert property (write_b1_q[b] == $past(port_ack[b]));
    a_write_as_acked :
    assert property (port_ack[b] |=> bank_addr[b] == $past(
        port_addr[b]
    ) && bank_wdata[b] == $past(
        port_data[b]
    ));
    // Every bank reads the row of the leaf walk seen in b0.
    a_read_row :
    assert property (read_b1_q |-> bank_addr[b] == $past(walk_b0_i.row[RULE_AW-1:0]));
  end
endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_acl_bucket ilx_acl_bucket_chk #(
    .RULES_PER_BUCKET(RULES_PER_BUCKET),
    .RULE_ROWS       (RULE_ROWS)
) u_ilx_acl_bucket_chk (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .walk_b0_i            (walk_b0_i),
    .commit_acl_rule_req_i(commit_acl_rule_req_i),
    .acl_commit_rule_ack_o(acl_commit_rule_ack_o),
    .read_b1_q            (read_b1_q),
    .write_b1_q           (write_b1_q),
    .addr_b1_q            (addr_b1_q),
    .wdata_b1_q           (wdata_b1_q)
);
`endif
