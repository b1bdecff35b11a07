// Assertions for ilx_top: stream rules at the ports, merge alignment, result
// FIFO never overflows (credits bound it), an uncorrectable entry leaves marked.
`ifndef SYNTHESIS
module ilx_top_chk
  import ilx_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = DEF_OUT_CREDITS,
    localparam int unsigned COUNT_W = $clog2(RESULT_FIFO_DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_ni,
    input logic               result_valid_o,
    input logic               result_ready_i,
    input ilx_result_t        result_o,
    input ilx_result_t        fifo_pop_result,
    input logic               fifo_pop_uncorr,
    input logic               cpl_tvalid_o,
    input logic               cpl_tready_i,
    input logic [ AXIS_W-1:0] cpl_tdata_o,
    input logic               cmd_tvalid_i,
    input logic               cmd_tready_o,
    input logic [ AXIS_W-1:0] cmd_tdata_i,
    input logic               cmd_tlast_i,
    input logic               lpm_res_valid,
    input logic               acl_res_valid,
    input logic               merge_fifo_valid,
    input logic               fifo_push_ready,
    input logic [COUNT_W-1:0] fifo_count
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  a_result_hold :
  assert property (result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o));

  // An uncorrectable result FIFO entry never leaves as an answer.
  a_result_uncorr_marked :
  assert property (result_valid_o && fifo_pop_uncorr |->
                   result_o.errors.lpm_ecc && result_o.errors.acl_ecc &&
                   !result_o.route_hit && !result_o.acl_hit && result_o.next_hop == '0 &&
                   result_o.route_len == '0 && result_o.acl_action == '0 &&
                   result_o.acl_rule == '0 && result_o.tag == fifo_pop_result.tag &&
                   result_o.epoch == fifo_pop_result.epoch);
  a_result_clean_as_read :
  assert property (result_valid_o && !fifo_pop_uncorr |-> result_o == fifo_pop_result);

  a_cpl_hold :
  assert property (cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o));

  // Source-side rule, checked so that a testbench fault is not read as a design fault.
  m_cmd_hold :
  assert property (cmd_tvalid_i && !cmd_tready_o |=>
                   cmd_tvalid_i && $stable(cmd_tdata_i) && $stable(cmd_tlast_i));

  a_merge_aligned :
  assert property (lpm_res_valid == acl_res_valid);

  a_fifo_no_overflow :
  assert property (merge_fifo_valid |-> fifo_push_ready);

  // Credits bound the backlog.
  a_fifo_backlog :
  assert property (32'(fifo_count) <= OUT_CREDITS);
endmodule

bind ilx_top ilx_top_chk #(
    .OUT_CREDITS(OUT_CREDITS)
) u_ilx_top_chk (
    .clk             (clk),
    .rst_ni          (rst_sync_n),
    .result_valid_o  (result_valid_o),
    .result_ready_i  (result_ready_i),
    .result_o        (result_o),
    .fifo_pop_result (fifo_pop_result),
    .fifo_pop_uncorr (fifo_pop_uncorr),
    .cpl_tvalid_o    (cpl_tvalid_o),
    .cpl_tready_i    (cpl_tready_i),
    .cpl_tdata_o     (cpl_tdata_o),
    .cmd_tvalid_i    (cmd_tvalid_i),
    .cmd_tready_o    (cmd_tready_o),
    .cmd_tdata_i     (cmd_tdata_i),
    .cmd_tlast_i     (cmd_tlast_i),
    .lpm_res_valid   (lpm_top_res.valid),
    .acl_res_valid   (acl_top_res.valid),
    .merge_fifo_valid(merge_fifo_valid),
    .fifo_push_ready (fifo_push_ready),
    .fifo_count      (fifo_count)
);
`endif
