// Assertions for ilx_top: stream rules at the ports, merge alignment, result
// FIFO never overflows (credits bound it).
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
