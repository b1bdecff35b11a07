// ilx_top's command framer: the shared framing (ilx_cmd_framer) with ilx_top's
// opcode table, decode of good packets into route or ACL commands, and the
// BAD_COMMAND or ECC_ERROR completion of bad ones.
module ilx_regs_framer
  import ilx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    // beats from the command FIFO, tlast from its own store beside it
    input  logic                         beat_valid_i,
    output logic                         beat_ready_o,
    input  logic           [ AXIS_W-1:0] beat_tdata_i,
    input  logic                         beat_tlast_i,
    input  logic                         beat_uncorr_i,
    // class queues
    output logic                         route_push_valid_o,
    input  logic                         route_push_ready_i,
    output ilx_route_cmd_t               route_push_cmd_o,
    output logic                         acl_push_valid_o,
    input  logic                         acl_push_ready_i,
    output ilx_acl_cmd_t                 acl_push_cmd_o,
    // BAD_COMMAND and ECC_ERROR completions
    output logic                         err_cpl_valid_o,
    input  logic                         err_cpl_ready_i,
    output ilx_cpl_t                     err_cpl_o,
    input  logic           [EPOCH_W-1:0] epoch_i,
    output logic                         idle_o
);
  // Views of the beat: reserved and pad bits are ignored, not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_cmd_hdr_t hdr;
  ilx_cmd_route_body_t route_body;
  ilx_cmd_flush_body_t flush_body;
  ilx_cmd_alloc_body_t alloc_body;
  ilx_cmd_free_body_t free_body;
  ilx_cmd_node_body_t node_body;
  ilx_cmd_rule_body_t rule_body;
  ilx_cmd_rule_beat1_t rule_beat1;
  ilx_cmd_flip_body_t flip_body;
  /* verilator lint_on UNUSEDSIGNAL */

  logic known_code;
  logic route_class;
  logic two_beats;
  logic pkt_valid;
  logic pkt_ready;
  logic pkt_body;
  logic rule_save;
  logic [TAG_W-1:0] pkt_tag;
  logic bad_valid;
  logic [3:0] bad_code;
  logic [TAG_W-1:0] bad_tag;
  logic bad_uncorr;
  logic framing_idle;
  logic err_set;

  // Beat 0 of ACL_WRITE_RULE waits here for its continuation.
  logic [2:0] rule_bank_q;
  logic [RULE_ROW_W-1:0] rule_row_q;
  logic [RULE_HI_W-1:0] rule_hi_q;

  logic err_valid_q;
  ilx_cpl_t err_cpl_q;

  assign hdr = ilx_cmd_hdr_t'(beat_tdata_i[31:0]);
  assign route_body = ilx_cmd_route_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign flush_body = ilx_cmd_flush_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign alloc_body = ilx_cmd_alloc_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign free_body = ilx_cmd_free_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign node_body = ilx_cmd_node_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign rule_body = ilx_cmd_rule_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign flip_body = ilx_cmd_flip_body_t'(beat_tdata_i[AXIS_W-1:32]);
  assign rule_beat1 = ilx_cmd_rule_beat1_t'(beat_tdata_i);

  // Opcode table: class and beat count of each code.
  always_comb begin
    known_code  = 1'b1;
    route_class = 1'b0;
    case (hdr.code)
      OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ROUTE_FLUSH, OP_ROUTE_RECLAIM: route_class = 1'b1;
      OP_ACL_ALLOC, OP_ACL_FREE, OP_ACL_WRITE_NODE, OP_ACL_WRITE_RULE, OP_ACL_FLIP,
          OP_ACL_REBUILD, OP_ACL_CLAIM:
      route_class = 1'b0;
      default: known_code = 1'b0;  // OP_NONE, 12..14 and a stray OP_CONT
    endcase
  end

  assign two_beats = (hdr.code == OP_ACL_WRITE_RULE);

  ilx_cmd_framer u_framing (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_hdr_i      (hdr),
      .beat_tlast_i    (beat_tlast_i),
      .beat_uncorr_i   (beat_uncorr_i),
      .code_known_i    (known_code),
      .code_two_beats_i(two_beats),
      .pkt_valid_o     (pkt_valid),
      .pkt_ready_i     (pkt_ready),
      .pkt_body_o      (pkt_body),
      .first_save_o    (rule_save),
      .pkt_tag_o       (pkt_tag),
      .bad_valid_o     (bad_valid),
      .bad_ready_i     (!err_valid_q),
      .bad_code_o      (bad_code),
      .bad_tag_o       (bad_tag),
      .bad_uncorr_o    (bad_uncorr),
      .idle_o          (framing_idle)
  );

  // A good packet goes to its class queue; the rule's continuation is an ACL command.
  assign route_push_valid_o = pkt_valid && !pkt_body && route_class;
  assign acl_push_valid_o = pkt_valid && (pkt_body || !route_class);
  assign pkt_ready = (pkt_body || !route_class) ? acl_push_ready_i : route_push_ready_i;
  // One completion register; a second error waits until it has drained.
  assign err_set = bad_valid && !err_valid_q;

  // Route decode
  always_comb begin
    route_push_cmd_o = '0;
    route_push_cmd_o.opcode = hdr.code;
    route_push_cmd_o.tag = hdr.tag;
    if (hdr.code == OP_ROUTE_RECLAIM) begin
      // no body: every other field stays 0
    end else if (hdr.code == OP_ROUTE_FLUSH) begin
      route_push_cmd_o.vrf = flush_body.vrf;
      route_push_cmd_o.af = flush_body.af;
      route_push_cmd_o.next_hop = flush_body.default_nh;
      route_push_cmd_o.default_valid = flush_body.default_valid;
    end else begin
      route_push_cmd_o.vrf = route_body.vrf;
      route_push_cmd_o.af = route_body.af;
      route_push_cmd_o.len = route_body.len;
      route_push_cmd_o.prefix = route_body.prefix;
      route_push_cmd_o.next_hop = route_body.next_hop;
    end
  end

  // ACL decode; in FR_BODY the command is the saved rule beat plus this one.
  always_comb begin
    acl_push_cmd_o = '0;
    if (pkt_body) begin
      acl_push_cmd_o.opcode = OP_ACL_WRITE_RULE;
      acl_push_cmd_o.tag = pkt_tag;
      acl_push_cmd_o.pool = rule_bank_q;
      acl_push_cmd_o.addr = CUT_PTR_W'(rule_row_q);
      acl_push_cmd_o.rule = ilx_rule_t'({rule_hi_q, rule_beat1.rule_lo});
    end else begin
      acl_push_cmd_o.opcode = hdr.code;
      acl_push_cmd_o.tag = hdr.tag;
      case (hdr.code)
        OP_ACL_ALLOC: begin
          acl_push_cmd_o.pool  = alloc_body.pool;
          acl_push_cmd_o.order = alloc_body.order;
        end
        OP_ACL_REBUILD: begin
          acl_push_cmd_o.pool  = alloc_body.pool;
          acl_push_cmd_o.order = {2'b00, alloc_body.order[0]};  // phase: 0 start, 1 end
        end
        OP_ACL_FREE, OP_ACL_CLAIM: begin
          acl_push_cmd_o.pool  = free_body.pool;
          acl_push_cmd_o.addr  = free_body.base;
          acl_push_cmd_o.order = free_body.order;
        end
        OP_ACL_WRITE_NODE: begin
          acl_push_cmd_o.pool = node_body.level;
          acl_push_cmd_o.addr = node_body.row;
          acl_push_cmd_o.node = node_body.node;
        end
        OP_ACL_FLIP: begin
          acl_push_cmd_o.table_id = flip_body.table_id;
          acl_push_cmd_o.root = flip_body.root;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_bank_q <= '0;
      rule_row_q  <= '0;
      rule_hi_q   <= '0;
    end else if (rule_save) begin
      rule_bank_q <= rule_body.bank;
      rule_row_q  <= rule_body.row;
      rule_hi_q   <= rule_body.rule_hi;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (err_set) begin
      err_valid_q <= 1'b1;
    end else if (err_cpl_ready_i) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_cpl_q <= '0;
    end else if (err_set) begin
      err_cpl_q.opcode <= ilx_opcode_e'(bad_code);
      err_cpl_q.status <= bad_uncorr ? ST_ECC_ERROR : ST_BAD_COMMAND;
      err_cpl_q.tag    <= bad_tag;
      err_cpl_q.epoch  <= epoch_i;
      err_cpl_q.data   <= '0;
    end
  end

  assign err_cpl_valid_o = err_valid_q;
  assign err_cpl_o = err_cpl_q;
  assign idle_o = framing_idle && !err_valid_q;
endmodule
