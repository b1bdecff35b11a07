// Probe of ilx_em_upd: per way, the registered read of the key's candidate row is
// compared with the command (match, same payload, empty, uncorrectable), and the
// decision flags of EM_INSERT and EM_DELETE are formed once every way has answered.
module ilx_em_upd_probe
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned WAYS = EM_DEF_WAYS
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           probe_i,             // the control waits on the probe
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_em_entry_t                  cmd_entry_i,         // valid not used
    input  logic            [    WAYS-1:0] rsp_valid_i,         // registered responses
    input  ilx_em_way_rsp_t                rsp_i       [WAYS],  // data and ecc_uncorr used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           decide_o,            // every way answered
    output logic            [    WAYS-1:0] match_o,             // readable row holding the key
    output logic                           any_match_o,
    output logic                           all_same_o,          // every match has the payload
    output logic                           any_uncorr_o,
    output logic                           any_empty_o,
    output logic            [EM_WAY_W-1:0] match_way_o,         // lowest way of each kind
    output logic            [EM_WAY_W-1:0] uncorr_way_o,
    output logic            [EM_WAY_W-1:0] empty_way_o
);
  logic [WAYS-1:0] match_q;
  logic [WAYS-1:0] same_q;
  logic [WAYS-1:0] empty_q;
  logic [WAYS-1:0] uncorr_q;
  logic [WAYS-1:0] got_q;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    ilx_em_entry_t word;
    logic          uncorr;
    assign word   = rsp_i[w].data;
    assign uncorr = rsp_i[w].ecc_uncorr;
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        got_q[w] <= 1'b0;
      end else if (!probe_i) begin
        got_q[w] <= 1'b0;
      end else if (rsp_valid_i[w]) begin
        got_q[w] <= 1'b1;
      end
    end
    always_ff @(posedge clk) begin
      if (rsp_valid_i[w]) begin
        match_q[w] <= ~uncorr & word.valid & (word.kind == cmd_entry_i.kind) &
                      (word.table_id == cmd_entry_i.table_id) & (word.value == cmd_entry_i.value);
        same_q[w] <= (word.next_hop == cmd_entry_i.next_hop) & (word.data == cmd_entry_i.data);
        empty_q[w] <= ~uncorr & ~word.valid;
        uncorr_q[w] <= uncorr;
      end
    end
  end

  assign decide_o = probe_i && (&got_q);
  assign match_o  = match_q;

  always_comb begin
    any_match_o  = |match_q;
    any_uncorr_o = |uncorr_q;
    any_empty_o  = |empty_q;
    all_same_o   = &(same_q | ~match_q);
    match_way_o  = '0;
    uncorr_way_o = '0;
    empty_way_o  = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (match_q[w]) match_way_o = EM_WAY_W'(w);
      if (uncorr_q[w]) uncorr_way_o = EM_WAY_W'(w);
      if (empty_q[w]) empty_way_o = EM_WAY_W'(w);
    end
  end

endmodule
