// Assertions for ilx_em_upd_ports: the control's request of each way (flush, drain or
// its own) is held until acked, and an ack goes to one requester only.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_em_upd_ports_chk
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned WAYS = EM_DEF_WAYS
) (
    input logic            clk,
    input logic            rst_ni,
    input ilx_em_way_req_t ctl_req   [WAYS],
    input logic            ctl_ack   [WAYS],
    input logic            srch_ack_o[WAYS]
);
  // Hold checks inside generate loops keep their own last value: $past of a
  // per-iteration signal is not reliable in Verilator.
  for (genvar w = 0; w < WAYS; w++) begin : g_hold
    ilx_em_way_req_t req;
    ilx_em_way_req_t req_q;
    logic            wait_q;
    assign req = ctl_req[w];
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= 1'b0;
        req_q  <= '0;
      end else begin
        wait_q <= req.valid && !ctl_ack[w];
        req_q  <= req;
      end
    end
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_ni) wait_q |-> req == req_q)
    else $error("way %0d: control request changed before its ack", w);

    a_one_ack :
    assert property (@(posedge clk) disable iff (!rst_ni) !(ctl_ack[w] && srch_ack_o[w]))
    else $error("way %0d: ack given to the control and the search at once", w);
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_em_upd_ports ilx_em_upd_ports_chk #(
    .WAYS(WAYS)
) u_ports_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .ctl_req   (ctl_req),
    .ctl_ack   (ctl_ack),
    .srch_ack_o(srch_ack_o)
);
`endif
