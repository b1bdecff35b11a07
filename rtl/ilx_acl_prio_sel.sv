// ACL priority select: lowest priority value among the matching rules, ties to
// the lowest bank. All pairs compare in parallel, so depth is one comparator.
module ilx_acl_prio_sel
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET
) (
    input  logic [RULES_PER_BUCKET-1:0]             match_i,
    input  logic [RULES_PER_BUCKET-1:0][PRIO_W-1:0] prio_i,
    output logic [RULES_PER_BUCKET-1:0]             winner_o  // one-hot, or zero without a match
);
  always_comb begin
    for (int i = 0; i < int'(RULES_PER_BUCKET); i++) begin
      winner_o[i] = match_i[i];
      for (int j = 0; j < int'(RULES_PER_BUCKET); j++) begin
        if (j < i) begin
          // a lower bank wins ties
          if (match_i[j] && (prio_i[j] <= prio_i[i])) winner_o[i] = 1'b0;
        end else if (j > i) begin
          if (match_i[j] && (prio_i[j] < prio_i[i])) winner_o[i] = 1'b0;
        end
      end
    end
  end
endmodule
