// Assertions for ilx_em_upd: E2 at every probe, no write to a way in its seed load
// or quiet window, epoch steps of one at a write or a flush's first access, filter
// only inside a flush, seed load only into an empty way, completions in command
// order, port requests held.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_em_upd_chk
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS,
    parameter int unsigned WAYS    = EM_DEF_WAYS
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            regs_upd_cmd_valid_i,
    input logic                            upd_regs_cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_em_cmd_t                     regs_upd_cmd_i,
    input logic                            upd_regs_cpl_valid_o,
    input logic                            regs_upd_cpl_ready_i,
    input ilx_em_cpl_t                     upd_regs_cpl_o,
    input ilx_em_way_req_t                 upd_pipe_way_req_o   [WAYS],
    input logic                            pipe_upd_way_ack_i   [WAYS],
    input ilx_em_seed_load_t               upd_hash_seed_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            hash_upd_seed_ready_i,
    input logic                            hash_upd_seed_done_i,
    input logic              [EPOCH_W-1:0] upd_epoch_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_em_filter_t                  upd_pipe_filter_o,
    /* verilator lint_on UNUSEDSIGNAL */
    // internal
    input logic                            in_flush,
    input logic                            probe_decide,
    input logic              [   WAYS-1:0] probe_match_q
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);

  logic [WAYS-1:0] way_write;
  logic            any_ack;

  always_comb begin
    any_ack = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      way_write[w] = pipe_upd_way_ack_i[w] & upd_pipe_way_req_o[w].valid &
                     upd_pipe_way_req_o[w].write;
      any_ack |= pipe_upd_way_ack_i[w] & upd_pipe_way_req_o[w].valid;
    end
  end

  // E2: a probe sees the key in at most one readable row (no move is in progress).
  a_probe_unique :
  assert property (@(posedge clk) disable iff (!rst_ni) probe_decide |-> $countones(
      probe_match_q
  ) <= 1)
  else $error("E2: the probed key is held in more than one readable row");

  // The epoch moves only at the edge ending the ack cycle of a write (a change's
  // write) or of the flush's first access (reads of row 0), by one; never after a
  // probe, search or scan read. past_valid_q keeps $past from reaching back across a
  // reset.
  logic past_valid_q;
  logic flush_acked_q;  // an access of this flush has been acked
  logic flush_first_ack;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q  <= 1'b0;
      flush_acked_q <= 1'b0;
    end else begin
      past_valid_q  <= 1'b1;
      flush_acked_q <= in_flush && (flush_acked_q || any_ack);
    end
  end
  assign flush_first_ack = in_flush && any_ack && !flush_acked_q;

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_ni) past_valid_q && upd_epoch_o != $past(
      upd_epoch_o
  ) |-> $past(
      |way_write || flush_first_ack
  ) && upd_epoch_o == $past(
      upd_epoch_o
  ) + 1)
  else $error("epoch changed outside a write or a flush's first access, or by more than one");

  a_filter_in_flush :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_pipe_filter_o.active |-> in_flush)
  else $error("flush filter active outside a flush");

  // Requests at the port are held until acked; the control's own requests are
  // checked in ilx_em_upd_ports_chk. Hold checks inside generate loops keep their
  // own last value: $past of a per-iteration signal is not reliable in Verilator.
  for (genvar w = 0; w < WAYS; w++) begin : g_hold
    // the pipe sees each request, search or control, held until acked
    ilx_em_way_req_t port_req;
    ilx_em_way_req_t port_req_q;
    logic            port_wait_q;
    assign port_req = upd_pipe_way_req_o[w];
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        port_wait_q <= 1'b0;
        port_req_q  <= '0;
      end else begin
        port_wait_q <= port_req.valid && !pipe_upd_way_ack_i[w];
        port_req_q  <= port_req;
      end
    end
    a_port_req_held :
    assert property (@(posedge clk) disable iff (!rst_ni) port_wait_q |-> port_req == port_req_q)
    else $error("way %0d: request at the port changed before its ack", w);
  end

  // Seed load window (offer to done) and the quiet window after it: no write to the way.
  logic                       seed_busy_q;
  logic        [EM_WAY_W-1:0] seed_way_q;
  int unsigned                quiet_q;
  logic                       window;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_busy_q <= 1'b0;
      seed_way_q <= '0;
      quiet_q <= 0;
    end else begin
      if (quiet_q != 0) quiet_q <= quiet_q - 1;
      if (upd_hash_seed_o.valid) begin
        seed_busy_q <= 1'b1;
        seed_way_q  <= upd_hash_seed_o.way;
      end
      if (seed_busy_q && hash_upd_seed_done_i) begin
        seed_busy_q <= 1'b0;
        quiet_q <= EM_QUIET_CYCLES;
      end
    end
  end

  assign window = upd_hash_seed_o.valid || seed_busy_q || quiet_q != 0;

  for (genvar w = 0; w < WAYS; w++) begin : g_quiet
    a_no_write_in_seed_window :
    assert property (@(posedge clk) disable iff (!rst_ni) window && (upd_hash_seed_o.valid ?
        upd_hash_seed_o.way : seed_way_q) == EM_WAY_W'(w) |-> !way_write[w])
    else $error("way %0d written during its seed load or quiet window", w);
  end

  // Shadow of the valid bits written through the way ports.
  logic        shadow_q   [WAYS] [EM_ROWS];
  int unsigned valid_count[WAYS];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int r = 0; r < int'(EM_ROWS); r++) shadow_q[w][r] <= 1'b0;
        valid_count[w] <= 0;
      end
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        if (way_write[w]) begin
          logic [ROW_W-1:0] row;
          row = upd_pipe_way_req_o[w].row[ROW_W-1:0];
          shadow_q[w][row] <= upd_pipe_way_req_o[w].data.valid;
          if (upd_pipe_way_req_o[w].data.valid && !shadow_q[w][row])
            valid_count[w] <= valid_count[w] + 1;
          if (!upd_pipe_way_req_o[w].data.valid && shadow_q[w][row])
            valid_count[w] <= valid_count[w] - 1;
        end
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_seed_empty
    a_seed_into_empty_way :
    assert property (@(posedge clk) disable iff (!rst_ni) upd_hash_seed_o.valid &&
        hash_upd_seed_ready_i && upd_hash_seed_o.way == EM_WAY_W'(w) |-> valid_count[w] == 0)
    else $error("seed load for way %0d, which holds %0d valid entries", w, valid_count[w]);
  end

  // Completions in command order, one per command.
  logic [TAG_W-1:0] tag_queue[$];
  ilx_em_opcode_e op_queue[$];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_queue.delete();
      op_queue.delete();
    end else begin
      if (upd_regs_cpl_valid_o && regs_upd_cpl_ready_i) begin
        a_cpl_has_cmd :
        assert (tag_queue.size() != 0)
        else $error("completion with no command outstanding");
        if (tag_queue.size() != 0) begin
          a_cpl_in_order :
          assert (upd_regs_cpl_o.tag == tag_queue[0] && upd_regs_cpl_o.opcode == op_queue[0])
          else
            $error(
                "completion tag %h opcode %0d, expected tag %h opcode %0d",
                upd_regs_cpl_o.tag,
                upd_regs_cpl_o.opcode,
                tag_queue[0],
                op_queue[0]
            );
          void'(tag_queue.pop_front());
          void'(op_queue.pop_front());
        end
      end
      if (regs_upd_cmd_valid_i && upd_regs_cmd_ready_o) begin
        tag_queue.push_back(regs_upd_cmd_i.tag);
        op_queue.push_back(regs_upd_cmd_i.opcode);
      end
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_em_upd_ctrl ilx_em_upd_chk #(
    .EM_ROWS(EM_ROWS),
    .WAYS   (WAYS)
) u_upd_chk (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .regs_upd_cmd_valid_i (regs_upd_cmd_valid_i),
    .upd_regs_cmd_ready_o (upd_regs_cmd_ready_o),
    .regs_upd_cmd_i       (regs_upd_cmd_i),
    .upd_regs_cpl_valid_o (upd_regs_cpl_valid_o),
    .regs_upd_cpl_ready_i (regs_upd_cpl_ready_i),
    .upd_regs_cpl_o       (upd_regs_cpl_o),
    .upd_pipe_way_req_o   (upd_pipe_way_req_o),
    .pipe_upd_way_ack_i   (pipe_upd_way_ack_i),
    .upd_hash_seed_o      (upd_hash_seed_o),
    .hash_upd_seed_ready_i(hash_upd_seed_ready_i),
    .hash_upd_seed_done_i (hash_upd_seed_done_i),
    .upd_epoch_o          (upd_epoch_o),
    .upd_pipe_filter_o    (upd_pipe_filter_o),
    .in_flush             (in_flush),
    .probe_decide         (probe_decide),
    .probe_match_q        (probe_match_q)
);
`endif
