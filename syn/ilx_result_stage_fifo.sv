// Layout harness for make pnr (not part of the design): the LPM result stage feeding the
// result FIFO as ilx_top joins them, so that the result flops' path into the FIFO's
// register-file write data is placed, clock-tree built and hold-repaired.
module ilx_result_stage_fifo
  import ilx_pkg::*;
  import ilx_lpm_pkg::*;
#(
    parameter  int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH,
    localparam int unsigned COUNT_W      = $clog2(RESULT_FIFO_DEPTH + 1)
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  ilx_lpm_walk_t                     walk_i,           // last node stage
    input  ilx_route_ctx_t                    ctx_i,
    // verilator lint_off UNUSEDSIGNAL
    input  ilx_acl_res_t                      acl_res_i,        // valid unused: the route half's
    // verilator lint_on UNUSEDSIGNAL
    output logic                              retire_valid_o,
    output logic                              retire_tag_o,
    input  ilx_result_upd_req_t               upd_req_i,
    output logic                              upd_ack_o,
    output ilx_result_upd_rsp_t               upd_rsp_o,
    output ilx_ecc_evt_t                      stage_ecc_evt_o,
    output logic                              lookup_rd_o,
    output logic                              result_valid_o,
    input  logic                              result_ready_i,
    output ilx_result_t                       result_o,
    output logic                              result_uncorr_o,
    output logic                              push_ready_o,
    output logic                [COUNT_W-1:0] count_o,
    output ilx_ecc_evt_t                      fifo_ecc_evt_o
);
  ilx_lpm_res_t lpm_res;
  ilx_result_t  merge_result;

  ilx_lpm_result_stage #(
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_result (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .walk_i        (walk_i),
      .ctx_i         (ctx_i),
      .res_o         (lpm_res),
      .retire_valid_o(retire_valid_o),
      .retire_tag_o  (retire_tag_o),
      .upd_req_i     (upd_req_i),
      .upd_ack_o     (upd_ack_o),
      .upd_rsp_o     (upd_rsp_o),
      .ecc_evt_o     (stage_ecc_evt_o),
      .lookup_rd_o   (lookup_rd_o)
  );

  // The merge of ilx_top: wires only.
  always_comb begin
    merge_result.tag = lpm_res.tag;
    merge_result.next_hop = lpm_res.next_hop;
    merge_result.route_len = lpm_res.route_len;
    merge_result.route_hit = lpm_res.route_hit;
    merge_result.acl_action = acl_res_i.action;
    merge_result.acl_rule = acl_res_i.rule_num;
    merge_result.acl_hit = acl_res_i.hit;
    merge_result.epoch = lpm_res.epoch;
    merge_result.errors.lpm_ecc = lpm_res.lpm_ecc;
    merge_result.errors.acl_ecc = acl_res_i.acl_ecc;
    merge_result.errors.bad_vrf = lpm_res.bad_vrf;
    merge_result.errors.bad_acl_table = acl_res_i.bad_acl_table;
  end

  ilx_fifo #(
      .WIDTH (RESULT_W),
      .DEPTH (RESULT_FIFO_DEPTH),
      .RAM_ID(RAM_ID_RESULT_FIFO),
      .BYPASS(1'b1)
  ) u_result_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(lpm_res.valid),
      .push_ready_o(push_ready_o),
      .push_data_i (merge_result),
      .pop_valid_o (result_valid_o),
      .pop_ready_i (result_ready_i),
      .pop_data_o  (result_o),
      .pop_uncorr_o(result_uncorr_o),
      .count_o     (count_o),
      .ecc_evt_o   (fifo_ecc_evt_o)
  );

endmodule
