// Assertions for ilx_em_pipe: bank access per cycle, acks only in update slots,
// reserved-cycle ready, credits, way port request hold, fixed latency and order.
`ifndef SYNTHESIS
module ilx_em_pipe_chk
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned WAYS        = EM_DEF_WAYS,
    parameter int unsigned OUT_CREDITS = EM_DEF_OUT_CREDITS
) (
    input logic                                        clk,
    input logic                                        rst_ni,
    input logic                                        reserved_i,
    input logic                                        key_valid_i,
    input logic                                        key_ready_o,
    input ilx_em_key_t                                 key_i,
    input logic                                        credit_return_i,
    input logic            [$clog2(OUT_CREDITS+1)-1:0] credits_q,
    input ilx_em_way_req_t                             upd_pipe_way_req_i [WAYS],
    input logic                                        pipe_upd_way_ack_o [WAYS],
    input ilx_em_way_rsp_t                             pipe_upd_way_rsp_o [WAYS],
    input logic                                        valid_t1,
    input logic            [                TAG_W-1:0] tag_t1,
    input logic                                        valid_t2,
    input logic                                        lookup_t2,
    input logic                                        pipe_result_valid_o,
    input logic            [                TAG_W-1:0] result_tag
);
  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  // Credits stay in range; a credit returns only for a key taken.
  a_credit_range :
  assert property (32'(credits_q) <= OUT_CREDITS);
  a_no_return_at_full :
  assert property (32'(credits_q) == OUT_CREDITS |-> !credit_return_i);
  a_reserved_no_ready :
  assert property (reserved_i |-> !key_ready_o);

  // Fixed latency EM_PIPE_LAT from the intake register, in key order.
  a_result_latency :
  assert property (valid_t1 |-> ##(EM_PIPE_LAT) pipe_result_valid_o);
  a_result_has_key :
  assert property (pipe_result_valid_o |-> $past(valid_t1, EM_PIPE_LAT));
  a_result_order :
  assert property (pipe_result_valid_o |-> result_tag == $past(tag_t1, EM_PIPE_LAT));

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    ilx_em_way_req_t req;
    logic            ack;
    logic            rsp_valid;
    assign req       = upd_pipe_way_req_i[w];
    assign ack       = pipe_upd_way_ack_o[w];
    assign rsp_valid = pipe_upd_way_rsp_o[w].valid;

    // One access per bank per cycle: the engine only where no key is observed.
    a_ack_update_slot :
    assert property (ack |-> !valid_t2 && !lookup_t2);
    a_ack_has_req :
    assert property (ack |-> req.valid);
    a_slot_acks_req :
    assert property (req.valid && !valid_t2 |-> ack);
    // The engine holds a request, fields stable, until its ack.
    ilx_em_way_req_t req_q;
    logic            waiting_q;  // a request not acked in the last cycle
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q     <= '0;
        waiting_q <= 1'b0;
      end else begin
        req_q     <= req;
        waiting_q <= req.valid & ~ack;
      end
    end
    a_req_hold :
    assert property (waiting_q |-> req.valid && req == req_q);
    // Read acks delayed EM_UPD_RD_LAT: the response comes exactly then.
    logic [EM_UPD_RD_LAT-1:0] read_ack_q;
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) read_ack_q <= '0;
      else read_ack_q <= {read_ack_q[EM_UPD_RD_LAT-2:0], ack & ~req.write};
    end
    a_read_rsp :
    assert property (rsp_valid == read_ack_q[EM_UPD_RD_LAT-1]);
  end

  // Key stream input rule (the source holds valid and data until ready).
  m_key_hold :
  assert property (key_valid_i && !key_ready_o |=> key_valid_i && $stable(key_i));
endmodule

bind ilx_em_pipe ilx_em_pipe_chk #(
    .WAYS       (WAYS),
    .OUT_CREDITS(OUT_CREDITS)
) u_em_pipe_chk (
    .clk                (clk),
    .rst_ni             (rst_ni),
    .reserved_i         (reserved_i),
    .key_valid_i        (key_valid_i),
    .key_ready_o        (key_ready_o),
    .key_i              (key_i),
    .credit_return_i    (credit_return_i),
    .credits_q          (credits_q),
    .upd_pipe_way_req_i (upd_pipe_way_req_i),
    .pipe_upd_way_ack_o (pipe_upd_way_ack_o),
    .pipe_upd_way_rsp_o (pipe_upd_way_rsp_o),
    .valid_t1           (valid_t1),
    .tag_t1             (tag_t1),
    .valid_t2           (valid_t2),
    .lookup_t2          (lookup_t2),
    .pipe_result_valid_o(pipe_result_valid_o),
    .result_tag         (pipe_result_o.tag)
);
`endif
