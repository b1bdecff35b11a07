// Assertions for ilx_em_regs: stream handshakes, framer outputs (reject codes, masked values,
// uncorrectable beats never decoded), completions in command order with the command's opcode
// and tag, APB response rules (the tlast store: ilx_cmd_intake_chk).
`ifndef SYNTHESIS
module ilx_em_regs_chk
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned OUTSTANDING_W = 3
) (
    input logic                               clk,
    input logic                               rst_ni,
    input logic                               init_done_i,
    input logic                               psel_i,
    input logic                               penable_i,
    input logic                               pready_o,
    input logic                               pslverr_o,
    input logic                               cmd_tready_o,
    input logic                               cmd_beat_valid,
    input logic                               cmd_beat_ready,
    input logic                               cmd_beat_tlast,
    input logic                               cmd_beat_uncorr,
    input logic                               framed_valid,
    input logic                               framed_ready,
    input ilx_em_cmd_t                        framed_cmd,
    input logic                               upd_cmd_valid,
    input logic                               upd_cmd_ready,
    input ilx_em_cmd_t                        upd_cmd,
    input logic                               upd_cpl_valid,
    input logic                               upd_cpl_ready,
    input ilx_em_opcode_e                     upd_cpl_opcode,
    input logic           [        TAG_W-1:0] upd_cpl_tag,
    input logic           [OUTSTANDING_W-1:0] outstanding,
    input logic                               cpl_tvalid_o,
    input logic                               cpl_tready_i,
    input logic           [       AXIS_W-1:0] cpl_tdata_o,
    input logic                               cpl_tlast_o
);
  localparam int unsigned CPL_PAD_LSB = $bits(ilx_em_cpl_beat_t) - 4;

  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  a_cmd_ready_after_init :
  assert property (!init_done_i |-> !cmd_tready_o);

  // Completion stream: valid holds with stable data until taken; one beat each.
  a_cpl_hold :
  assert property (cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o));
  a_cpl_tlast :
  assert property (cpl_tvalid_o |-> cpl_tlast_o);
  a_cpl_pad_zero :
  assert property (cpl_tvalid_o |-> cpl_tdata_o[AXIS_W-1:CPL_PAD_LSB] == '0);

  // Framer and engine port: a waiting command holds; reject codes; a good command has
  // an opcode and fields the engine can use as they are.
  a_framed_hold :
  assert property (framed_valid && !framed_ready |=> framed_valid && $stable(framed_cmd));
  a_upd_cmd_hold :
  assert property (upd_cmd_valid && !upd_cmd_ready |=> upd_cmd_valid && $stable(upd_cmd));
  a_reject_code :
  assert property (upd_cmd_valid |-> upd_cmd.reject inside {EM_ST_OK, EM_ST_BAD_COMMAND,
                                                            EM_ST_ECC_ERROR});
  a_good_opcode :
  assert property (upd_cmd_valid && upd_cmd.reject == EM_ST_OK |-> upd_cmd.opcode inside {
      EM_INSERT, EM_DELETE, EM_REHASH, EM_FLUSH, EM_CLEAR_ROW, EM_READ_ROW});
  a_good_value_masked :
  assert property (upd_cmd_valid && upd_cmd.reject == EM_ST_OK |-> upd_cmd.value == em_mask_value(
      upd_cmd.kind, upd_cmd.value
  ));
  a_good_kind :
  assert property (upd_cmd_valid && upd_cmd.reject == EM_ST_OK &&
                   upd_cmd.opcode inside {EM_INSERT, EM_DELETE, EM_FLUSH} |->
                   upd_cmd.kind != EM_KIND_RESERVED);
  a_good_way :
  assert property (upd_cmd_valid && upd_cmd.reject == EM_ST_OK &&
                   upd_cmd.opcode inside {EM_REHASH, EM_CLEAR_ROW, EM_READ_ROW} |->
                   upd_cmd.way < EM_WAY_W'(EM_MAX_WAYS));
  a_good_seed :
  assert property (upd_cmd_valid && upd_cmd.reject == EM_ST_OK && upd_cmd.opcode == EM_REHASH
                   |-> upd_cmd.seed != '0);

  // Uncorrectable command beats: from such a beat to its packet's tlast nothing is
  // decoded, and the packet leaves ECC_ERROR with its last beat.
  logic cmd_beat_take;
  logic bad_packet_q;  // an uncorrectable beat was taken, tlast not yet
  assign cmd_beat_take = cmd_beat_valid && cmd_beat_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) bad_packet_q <= 1'b0;
    else if (cmd_beat_take) bad_packet_q <= !cmd_beat_tlast && (bad_packet_q || cmd_beat_uncorr);
  end

  a_uncorr_not_decoded :
  assert property (framed_valid && (cmd_beat_uncorr || bad_packet_q) |->
                   framed_cmd.reject == EM_ST_ECC_ERROR);
  a_uncorr_packet_completes :
  assert property (cmd_beat_take && cmd_beat_tlast && (cmd_beat_uncorr || bad_packet_q) |->
                   framed_valid && framed_ready && framed_cmd.reject == EM_ST_ECC_ERROR);

  // Completions come in command order, each with its command's opcode and tag; the
  // outstanding count never wraps.
  logic [$bits(ilx_em_opcode_e)+TAG_W-1:0] pending[$];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
    end else begin
      if (upd_cpl_valid && upd_cpl_ready) begin
        a_cpl_in_order :
        assert (pending.size() > 0 && pending[0] == {upd_cpl_opcode, upd_cpl_tag})
        else $error("completion %h/%h out of command order", upd_cpl_opcode, upd_cpl_tag);
        if (pending.size() > 0) void'(pending.pop_front());
      end
      if (upd_cmd_valid && upd_cmd_ready) pending.push_back({upd_cmd.opcode, upd_cmd.tag});
    end
  end

  a_outstanding_bound :
  assert property (outstanding != '1);

  // APB: zero wait states; an error only in an access phase.
  a_pready :
  assert property (pready_o);
  a_pslverr_access :
  assert property (pslverr_o |-> psel_i && penable_i);
endmodule

bind ilx_em_regs ilx_em_regs_chk #(
    .OUTSTANDING_W(OUTSTANDING_W)
) u_ilx_em_regs_chk (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .cmd_tready_o   (cmd_tready_o),
    .cmd_beat_valid (cmd_beat_valid),
    .cmd_beat_ready (cmd_beat_ready),
    .cmd_beat_tlast (cmd_beat_tlast),
    .cmd_beat_uncorr(cmd_beat_uncorr),
    .framed_valid   (framed_valid),
    .framed_ready   (framed_ready),
    .framed_cmd     (framed_cmd),
    .upd_cmd_valid  (regs_upd_cmd_valid_o),
    .upd_cmd_ready  (upd_regs_cmd_ready_i),
    .upd_cmd        (regs_upd_cmd_o),
    .upd_cpl_valid  (upd_regs_cpl_valid_i),
    .upd_cpl_ready  (regs_upd_cpl_ready_o),
    .upd_cpl_opcode (upd_regs_cpl_i.opcode),
    .upd_cpl_tag    (upd_regs_cpl_i.tag),
    .outstanding    (outstanding_q),
    .cpl_tvalid_o   (cpl_tvalid_o),
    .cpl_tready_i   (cpl_tready_i),
    .cpl_tdata_o    (cpl_tdata_o),
    .cpl_tlast_o    (cpl_tlast_o)
);
`endif
