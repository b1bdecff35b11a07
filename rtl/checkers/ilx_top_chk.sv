// Assertions for ilx_top: stream rules at the ports, merge alignment, result
// FIFO never overflows (credits bound it).
module ilx_top_chk
  import ilx_pkg::*;
(
    input logic                      clk,
    input logic                      rst_ni,
    input logic                      result_valid_o,
    input logic                      result_ready_i,
    input ilx_result_t               result_o,
    input logic                      cpl_tvalid_o,
    input logic                      cpl_tready_i,
    input logic         [AXIS_W-1:0] cpl_tdata_o,
    input logic                      cmd_tvalid_i,
    input logic                      cmd_tready_o,
    input logic         [AXIS_W-1:0] cmd_tdata_i,
    input logic                      cmd_tlast_i,
    input ilx_lpm_res_t              lpm_top_res,
    input ilx_acl_res_t              acl_top_res,
    input logic                      merge_fifo_valid,
    input logic                      fifo_push_ready
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni); a_result_hold :
  assert property (result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o));
  a_cpl_hold :
  assert property (cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o));
  m_cmd_hold :
  assert property (cmd_tvalid_i && !cmd_tready_o |=> cmd_tvalid_i && $stable(
      cmd_tdata_i
  ) && $stable(
      cmd_tlast_i
  ));
  a_merge_aligned :
  assert property (lpm_top_res.valid == acl_top_res.valid);
  a_fifo_no_overflow :
  assert property (merge_fifo_valid |-> fifo_push_ready);
endmodule

bind ilx_top ilx_top_chk u_ilx_top_chk (
    .clk             (clk),
    .rst_ni          (rst_sync_n),
    .result_valid_o  (result_valid_o),
    .result_ready_i  (result_ready_i),
    .result_o        (result_o),
    .cpl_tvalid_o    (cpl_tvalid_o),
    .cpl_tready_i    (cpl_tready_i),
    .cpl_tdata_o     (cpl_tdata_o),
    .cmd_tvalid_i    (cmd_tvalid_i),
    .cmd_tready_o    (cmd_tready_o),
    .cmd_tdata_i     (cmd_tdata_i),
    .cmd_tlast_i     (cmd_tlast_i),
    .lpm_top_res     (lpm_top_res),
    .acl_top_res     (acl_top_res),
    .merge_fifo_valid(merge_fifo_valid),
    .fifo_push_ready (fifo_push_ready)
);
