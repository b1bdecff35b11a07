// Command packet framing shared by both blocks: beat count, continuation code and
// tlast checks, drop through tlast after an error, ECC_ERROR for an uncorrectable beat.
// The block gives its opcode table (known code, two-beat code) and decodes good packets.
module ilx_cmd_framer
  import ilx_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    // beats from the command FIFO, tlast from its own store beside it
    input logic beat_valid_i,
    output logic beat_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_cmd_hdr_t beat_hdr_i,  // tdata[31:0]; reserved bits ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input logic beat_tlast_i,
    input logic beat_uncorr_i,
    // the block's opcode table, for beat_hdr_i.code
    input logic code_known_i,
    input logic code_two_beats_i,
    // good packet: its last beat is at the FIFO head
    output logic pkt_valid_o,
    input logic pkt_ready_i,
    output logic pkt_body_o,  // the continuation beat of a two-beat packet
    output logic first_save_o,  // beat 0 of a two-beat packet is taken
    output logic [TAG_W-1:0] pkt_tag_o,
    // bad packet: completes with its first beat's code and tag
    output logic bad_valid_o,
    input logic bad_ready_i,
    output logic [3:0] bad_code_o,
    output logic [TAG_W-1:0] bad_tag_o,
    output logic bad_uncorr_o,  // ECC_ERROR, else BAD_COMMAND
    output logic idle_o  // at a packet boundary
);
  typedef enum logic [1:0] {
    FR_HEAD = 2'd0,  // expecting a packet's first beat
    FR_BODY = 2'd1,  // expecting the continuation beat of a two-beat packet
    FR_DROP = 2'd2   // discarding through tlast after an error; completes at tlast
  } ilx_framer_state_e;

  ilx_framer_state_e state_q;
  ilx_framer_state_e state_d;
  logic [1:0] expected_beats;
  logic head_bad;
  logic body_bad;
  logic beat_take;
  logic drop_save;
  logic drop_mark;
  logic [3:0] err_code;
  logic [TAG_W-1:0] err_tag;
  logic err_uncorr;

  // Beat 0 of a two-beat packet: its code and tag, for the completion of a bad body.
  logic [3:0] first_code_q;
  logic [TAG_W-1:0] first_tag_q;
  // A dropped packet's first-beat code and tag, and whether any of its beats was
  // uncorrectable; its completion leaves with its last beat.
  logic [3:0] drop_code_q;
  logic [TAG_W-1:0] drop_tag_q;
  logic drop_uncorr_q;

  assign expected_beats = code_two_beats_i ? 2'd2 : 2'd1;
  // Two-beat packets must not end on beat 0; one-beat packets must end there.
  assign head_bad = !code_known_i || (beat_hdr_i.beats != expected_beats) ||
      (beat_tlast_i != (expected_beats == 2'd1));
  assign body_bad = (beat_hdr_i.code != OP_CONT) || !beat_tlast_i;

  // An error beat with tlast completes at once (when the block takes it); one without
  // tlast is taken and the packet completes at its last beat. An uncorrectable beat is
  // never decoded: it is the error whatever it says.
  always_comb begin
    state_d = state_q;
    beat_take = 1'b0;
    pkt_valid_o = 1'b0;
    bad_valid_o = 1'b0;
    first_save_o = 1'b0;
    drop_save = 1'b0;
    drop_mark = 1'b0;
    err_code = beat_hdr_i.code;
    err_tag = beat_hdr_i.tag;
    err_uncorr = beat_uncorr_i;
    case (state_q)
      FR_HEAD: begin
        if (beat_valid_i) begin
          if (beat_uncorr_i || head_bad) begin
            bad_valid_o = beat_tlast_i;
            beat_take = !beat_tlast_i || bad_ready_i;
            drop_save = !beat_tlast_i;
            state_d = beat_tlast_i ? FR_HEAD : FR_DROP;
          end else if (expected_beats == 2'd2) begin
            beat_take = 1'b1;
            first_save_o = 1'b1;
            state_d = FR_BODY;
          end else begin
            pkt_valid_o = 1'b1;
            beat_take   = pkt_ready_i;
          end
        end
      end
      FR_BODY: begin
        err_code = first_code_q;
        err_tag  = first_tag_q;
        if (beat_valid_i) begin
          if (beat_uncorr_i || body_bad) begin
            bad_valid_o = beat_tlast_i;
            beat_take = !beat_tlast_i || bad_ready_i;
            drop_save = !beat_tlast_i;
            state_d = beat_tlast_i ? FR_HEAD : FR_DROP;
          end else begin
            pkt_valid_o = 1'b1;
            beat_take = pkt_ready_i;
            state_d = FR_HEAD;
          end
        end
      end
      FR_DROP: begin
        err_code   = drop_code_q;
        err_tag    = drop_tag_q;
        err_uncorr = drop_uncorr_q || beat_uncorr_i;
        if (beat_valid_i) begin
          bad_valid_o = beat_tlast_i;
          beat_take   = !beat_tlast_i || bad_ready_i;
          drop_mark   = !beat_tlast_i && beat_uncorr_i;
          if (beat_tlast_i) state_d = FR_HEAD;
        end
      end
      default: state_d = FR_HEAD;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FR_HEAD;
    end else if (beat_take) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_code_q <= '0;
      first_tag_q  <= '0;
    end else if (first_save_o) begin
      first_code_q <= beat_hdr_i.code;
      first_tag_q  <= beat_hdr_i.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_code_q   <= '0;
      drop_tag_q    <= '0;
      drop_uncorr_q <= 1'b0;
    end else if (drop_save) begin
      drop_code_q   <= err_code;
      drop_tag_q    <= err_tag;
      drop_uncorr_q <= err_uncorr;
    end else if (drop_mark) begin
      drop_uncorr_q <= 1'b1;
    end
  end

  assign beat_ready_o = beat_take;
  assign pkt_body_o = (state_q == FR_BODY);
  assign pkt_tag_o = (state_q == FR_BODY) ? first_tag_q : beat_hdr_i.tag;
  assign bad_code_o = err_code;
  assign bad_tag_o = err_tag;
  assign bad_uncorr_o = err_uncorr;
  assign idle_o = (state_q == FR_HEAD);
endmodule
