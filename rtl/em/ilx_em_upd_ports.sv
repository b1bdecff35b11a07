// Way ports of ilx_em_upd: the control's request per way (flush, drain or its own),
// arbitration with the search, the acks back to each requester, and the control's
// registered read responses.
module ilx_em_upd_ports
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned WAYS = EM_DEF_WAYS
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    // requesters, each request a flop held until its ack
    input  ilx_em_way_req_t                main_req_i        [WAYS],
    input  ilx_em_way_req_t                flush_req_i       [WAYS],
    input  ilx_em_way_req_t                drain_req_i,
    input  logic            [EM_WAY_W-1:0] drain_way_i,
    input  ilx_em_way_req_t                srch_req_i        [WAYS],
    output logic                           main_ack_o        [WAYS],
    output logic                           flush_ack_o       [WAYS],
    output logic                           drain_ack_o,
    output logic                           srch_ack_o        [WAYS],
    // the pipe's way ports
    output ilx_em_way_req_t                upd_pipe_way_req_o[WAYS],
    input  logic                           pipe_upd_way_ack_i[WAYS],
    input  ilx_em_way_rsp_t                pipe_upd_way_rsp_i[WAYS],
    // the control's read responses, registered; sel_* is the way of the command
    output logic            [    WAYS-1:0] ctl_rsp_valid_o,
    output ilx_em_way_rsp_t                ctl_rsp_o         [WAYS],
    input  logic            [EM_WAY_W-1:0] sel_way_i,
    output logic                           sel_rsp_valid_o,
    output ilx_em_way_rsp_t                sel_rsp_o
);
  localparam int unsigned RD_LAT = EM_UPD_RD_LAT;

  ilx_em_way_req_t              ctl_req                                                      [WAYS];
  logic                         ctl_ack                                                      [WAYS];
  logic            [  WAYS-1:0] ctl_present;  // the control's request is the one at the port
  logic            [  WAYS-1:0] ctl_lock_q;  // it was presented and not acked last cycle
  logic            [RD_LAT-1:0] rd_track_q                                                   [WAYS];
  logic            [  WAYS-1:0] ctl_rsp_valid_q;
  ilx_em_way_rsp_t              ctl_rsp_q                                                    [WAYS];

  // Requests only: no ack is read here, so the port request never waits on its own ack.
  // A request presented and not acked stays presented: the pipe sees every request
  // held until its ack, so the search's request waits behind a control one already up.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (flush_req_i[w].valid) ctl_req[w] = flush_req_i[w];
      else if (drain_req_i.valid && drain_way_i == EM_WAY_W'(w)) ctl_req[w] = drain_req_i;
      else ctl_req[w] = main_req_i[w];
      ctl_present[w] = ctl_lock_q[w] | ~srch_req_i[w].valid;
      upd_pipe_way_req_o[w] = ctl_present[w] ? ctl_req[w] : srch_req_i[w];
    end
  end

  // Acks back to the requester presented at each port.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      srch_ack_o[w] = pipe_upd_way_ack_i[w] & ~ctl_present[w];
      ctl_ack[w] = pipe_upd_way_ack_i[w] & ctl_present[w] & ctl_req[w].valid;
      flush_ack_o[w] = ctl_ack[w] & flush_req_i[w].valid;
      main_ack_o[w] = ctl_ack[w] & main_req_i[w].valid;
    end
    drain_ack_o = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (drain_way_i == EM_WAY_W'(w)) begin
        drain_ack_o = ctl_ack[w] & drain_req_i.valid & ~flush_req_i[w].valid;
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_lock
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) ctl_lock_q[w] <= 1'b0;
      else ctl_lock_q[w] <= ctl_present[w] & ctl_req[w].valid & ~pipe_upd_way_ack_i[w];
    end
  end

  // The control's reads: response RD_LAT cycles after its ack, registered here
  // (the pipe drives it from its correction logic).
  for (genvar w = 0; w < WAYS; w++) begin : g_rsp
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_track_q[w] <= '0;
        ctl_rsp_valid_q[w] <= 1'b0;
      end else begin
        rd_track_q[w] <= {rd_track_q[w][RD_LAT-2:0], ctl_ack[w] & ~ctl_req[w].write};
        ctl_rsp_valid_q[w] <= rd_track_q[w][RD_LAT-1];
      end
    end
    always_ff @(posedge clk) begin
      if (rd_track_q[w][RD_LAT-1]) ctl_rsp_q[w] <= pipe_upd_way_rsp_i[w];
    end
  end

  always_comb begin
    sel_rsp_valid_o = 1'b0;
    sel_rsp_o = ctl_rsp_q[0];
    for (int w = 0; w < WAYS; w++) begin
      if (sel_way_i == EM_WAY_W'(w)) begin
        sel_rsp_valid_o = ctl_rsp_valid_q[w];
        sel_rsp_o = ctl_rsp_q[w];
      end
    end
  end

  assign ctl_rsp_valid_o = ctl_rsp_valid_q;
  assign ctl_rsp_o = ctl_rsp_q;

endmodule
