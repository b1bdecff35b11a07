// One ACL rule comparator: af, source and destination prefixes, port ranges,
// and masked protocol, DSCP and TCP flags.
module ilx_acl_rule_match
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  ilx_rule_t    rule_i,  // priority, action and number go to the select
    // verilator lint_on UNUSEDSIGNAL
    input  ilx_acl_key_t key_i,
    output logic         match_o
);
  logic [ SRC_W-1:0] src_mask;
  logic [ADDR_W-1:0] dst_mask;
  logic              af_ok;
  logic              src_ok;
  logic              dst_ok;
  logic              sport_ok;
  logic              dport_ok;
  logic              proto_ok;
  logic              dscp_ok;
  logic              flags_ok;

  // Top len bits set; a length past the field width covers the whole field.
  assign src_mask = ~({SRC_W{1'b1}} >> rule_i.src_len);
  assign dst_mask = ~({ADDR_W{1'b1}} >> rule_i.dst_len);

  assign af_ok = !rule_i.af_care || (rule_i.af == key_i.af);
  assign src_ok = ((rule_i.src_prefix ^ key_i.src) & src_mask) == '0;
  assign dst_ok = ((rule_i.dst_prefix ^ key_i.dst) & dst_mask) == '0;
  assign sport_ok = (key_i.sport >= rule_i.sport_lo) && (key_i.sport <= rule_i.sport_hi);
  assign dport_ok = (key_i.dport >= rule_i.dport_lo) && (key_i.dport <= rule_i.dport_hi);
  assign proto_ok = ((rule_i.proto ^ key_i.proto) & rule_i.proto_mask) == '0;
  assign dscp_ok = ((rule_i.dscp ^ key_i.dscp) & rule_i.dscp_mask) == '0;
  assign flags_ok = ((rule_i.tcp_flags ^ key_i.tcp_flags) & rule_i.tcp_flags_mask) == '0;

  assign match_o = rule_i.valid && af_ok && src_ok && dst_ok && sport_ok && dport_ok &&
                   proto_ok && dscp_ok && flags_ok;
endmodule
