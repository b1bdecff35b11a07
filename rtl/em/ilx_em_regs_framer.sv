// Exact-match command framer: the shared framing (ilx_cmd_framer) with the block's
// opcode table, decode and field checks. Every packet leaves in order as one
// ilx_em_cmd_t; a bad one carries its status in `reject` and is completed by ilx_em_upd.
module ilx_em_regs_framer
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    // beats from the command FIFO, tlast from its own store beside it
    input  logic                     beat_valid_i,
    output logic                     beat_ready_o,
    input  logic        [AXIS_W-1:0] beat_tdata_i,
    input  logic                     beat_tlast_i,
    input  logic                     beat_uncorr_i,
    // decoded commands, good and rejected, in packet order
    output logic                     cmd_valid_o,
    input  logic                     cmd_ready_i,
    output ilx_em_cmd_t              cmd_o,
    output logic                     idle_o
);
  // Views of the beat: pad bits are ignored, not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_cmd_hdr_t                        hdr;
  ilx_em_cmd_entry_body_t              entry_body;
  ilx_em_cmd_rehash_body_t             rehash_body;
  ilx_em_cmd_flush_body_t              flush_body;
  ilx_em_cmd_row_body_t                row_body;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                known_code;
  logic                                pkt_valid;
  logic                                bad_valid;
  logic                    [      3:0] bad_code;
  logic                    [TAG_W-1:0] bad_tag;
  logic                                bad_uncorr;
  logic                                field_bad;
  ilx_em_cmd_t                         good_cmd;
  // Every exact-match command is one beat: the two-beat outputs stay idle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                pkt_body;
  logic                                first_save;
  logic                    [TAG_W-1:0] pkt_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr = ilx_cmd_hdr_t'(beat_tdata_i[31:0]);
  assign entry_body = ilx_em_cmd_entry_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign rehash_body = ilx_em_cmd_rehash_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign flush_body = ilx_em_cmd_flush_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign row_body = ilx_em_cmd_row_body_t'(beat_tdata_i[AXIS_W-1:32]);

  always_comb begin
    case (ilx_em_opcode_e'(hdr.code))
      EM_INSERT, EM_DELETE, EM_REHASH, EM_FLUSH, EM_CLEAR_ROW, EM_READ_ROW: known_code = 1'b1;
      default: known_code = 1'b0;  // 0, 7..14 and a stray continuation
    endcase
  end

  ilx_cmd_framer u_framing (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_hdr_i      (hdr),
      .beat_tlast_i    (beat_tlast_i),
      .beat_uncorr_i   (beat_uncorr_i),
      .code_known_i    (known_code),
      .code_two_beats_i(1'b0),
      .pkt_valid_o     (pkt_valid),
      .pkt_ready_i     (cmd_ready_i),
      .pkt_body_o      (pkt_body),
      .first_save_o    (first_save),
      .pkt_tag_o       (pkt_tag),
      .bad_valid_o     (bad_valid),
      .bad_ready_i     (cmd_ready_i),
      .bad_code_o      (bad_code),
      .bad_tag_o       (bad_tag),
      .bad_uncorr_o    (bad_uncorr),
      .idle_o          (idle_o)
  );

  // Decode and field checks of a well-framed packet (exact-match interface, Commands).
  always_comb begin
    good_cmd = '0;
    good_cmd.opcode = ilx_em_opcode_e'(hdr.code);
    good_cmd.tag = hdr.tag;
    field_bad = 1'b0;
    case (ilx_em_opcode_e'(hdr.code))
      EM_INSERT, EM_DELETE: begin
        good_cmd.kind = entry_body.kind;
        good_cmd.table_id = entry_body.table_id;
        good_cmd.value = em_mask_value(entry_body.kind, entry_body.value);
        good_cmd.next_hop = entry_body.next_hop;
        good_cmd.data = entry_body.data;
        field_bad = (entry_body.kind == EM_KIND_RESERVED);
      end
      EM_REHASH: begin
        good_cmd.way = rehash_body.way;
        good_cmd.seed = rehash_body.seed;
        field_bad = (rehash_body.way >= EM_WAY_W'(EM_MAX_WAYS)) || (rehash_body.seed == '0);
      end
      EM_FLUSH: begin
        good_cmd.kind = flush_body.kind;
        good_cmd.table_id = flush_body.table_id;
        field_bad = (flush_body.kind == EM_KIND_RESERVED);
      end
      EM_CLEAR_ROW, EM_READ_ROW: begin
        good_cmd.way = row_body.way;
        good_cmd.row = row_body.row;
        // 15-bit compare: EM_ROWS = 16K does not fit the row field
        field_bad = (row_body.way >= EM_WAY_W'(EM_MAX_WAYS)) ||
            ({1'b0, row_body.row} >= (EM_ROW_W + 1)'(EM_ROWS));
      end
      default: ;
    endcase
    good_cmd.reject = field_bad ? EM_ST_BAD_COMMAND : EM_ST_OK;
  end

  // At most one of the two is valid: the framing sees one beat at a time.
  always_comb begin
    if (bad_valid) begin
      cmd_o = '0;
      cmd_o.opcode = ilx_em_opcode_e'(bad_code);
      cmd_o.tag = bad_tag;
      cmd_o.reject = bad_uncorr ? EM_ST_ECC_ERROR : EM_ST_BAD_COMMAND;
    end else begin
      cmd_o = good_cmd;
    end
  end

  assign cmd_valid_o = pkt_valid | bad_valid;
endmodule
