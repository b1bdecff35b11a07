// Command framer: checks beat count, continuation codes and tlast, decodes
// good packets into route or ACL commands, and completes bad ones BAD_COMMAND,
// or ECC_ERROR when a beat was uncorrectable in the command FIFO.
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
  typedef enum logic [1:0] {
    FR_HEAD = 2'd0,  // expecting a packet's first beat
    FR_BODY = 2'd1,  // expecting the continuation beat of ACL_WRITE_RULE
    FR_DROP = 2'd2   // discarding through tlast after an error; completes at tlast
  } ilx_framer_state_e;

  ilx_framer_state_e state_q;
  ilx_framer_state_e state_d;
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
  logic [1:0] expected_beats;
  logic head_bad;
  logic body_bad;
  logic err_free;
  logic err_set;
  ilx_opcode_e err_code;
  logic [TAG_W-1:0] err_tag;
  logic err_uncorr;
  logic drop_save;
  logic drop_mark;
  logic beat_take;
  logic rule_save;

  // Beat 0 of ACL_WRITE_RULE waits here for its continuation.
  logic [TAG_W-1:0] rule_tag_q;
  logic [2:0] rule_bank_q;
  logic [RULE_ROW_W-1:0] rule_row_q;
  logic [RULE_HI_W-1:0] rule_hi_q;

  // A dropped packet's first-beat code and tag, and whether any of its beats
  // was uncorrectable; its completion leaves with its last beat.
  ilx_opcode_e drop_code_q;
  logic [TAG_W-1:0] drop_tag_q;
  logic drop_uncorr_q;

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

  assign expected_beats = (hdr.code == OP_ACL_WRITE_RULE) ? 2'd2 : 2'd1;
  // Two-beat packets must not end on beat 0; one-beat packets must end there.
  assign head_bad = !known_code || (hdr.beats != expected_beats) ||
      (beat_tlast_i != (expected_beats == 2'd1));
  assign body_bad = (rule_beat1.code != OP_CONT) || !beat_tlast_i;

  // One completion register; a second error waits until it has drained.
  assign err_free = !err_valid_q;

  // An error beat with tlast completes at once (when the completion register is
  // free); one without tlast is taken and the packet completes at its last beat.
  // An uncorrectable beat is never decoded: it is the error whatever it says.
  always_comb begin
    state_d = state_q;
    beat_take = 1'b0;
    err_set = 1'b0;
    err_code = hdr.code;
    err_tag = hdr.tag;
    err_uncorr = beat_uncorr_i;
    drop_save = 1'b0;
    drop_mark = 1'b0;
    rule_save = 1'b0;
    route_push_valid_o = 1'b0;
    acl_push_valid_o = 1'b0;
    case (state_q)
      FR_HEAD: begin
        if (beat_valid_i) begin
          if (beat_uncorr_i || head_bad) begin
            beat_take = !beat_tlast_i || err_free;
            err_set   = beat_tlast_i && err_free;
            drop_save = !beat_tlast_i;
            state_d   = beat_tlast_i ? FR_HEAD : FR_DROP;
          end else if (expected_beats == 2'd2) begin
            beat_take = 1'b1;
            rule_save = 1'b1;
            state_d   = FR_BODY;
          end else if (route_class) begin
            route_push_valid_o = 1'b1;
            beat_take = route_push_ready_i;
          end else begin
            acl_push_valid_o = 1'b1;
            beat_take = acl_push_ready_i;
          end
        end
      end
      FR_BODY: begin
        err_code = OP_ACL_WRITE_RULE;
        err_tag  = rule_tag_q;
        if (beat_valid_i) begin
          if (beat_uncorr_i || body_bad) begin
            beat_take = !beat_tlast_i || err_free;
            err_set   = beat_tlast_i && err_free;
            drop_save = !beat_tlast_i;
            state_d   = beat_tlast_i ? FR_HEAD : FR_DROP;
          end else begin
            acl_push_valid_o = 1'b1;
            beat_take = acl_push_ready_i;
            state_d = FR_HEAD;
          end
        end
      end
      FR_DROP: begin
        err_code   = drop_code_q;
        err_tag    = drop_tag_q;
        err_uncorr = drop_uncorr_q || beat_uncorr_i;
        if (beat_valid_i) begin
          beat_take = !beat_tlast_i || err_free;
          err_set   = beat_tlast_i && err_free;
          drop_mark = !beat_tlast_i && beat_uncorr_i;
          if (beat_tlast_i) state_d = FR_HEAD;
        end
      end
      default: state_d = FR_HEAD;
    endcase
  end

  assign beat_ready_o = beat_take;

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
    if (state_q == FR_BODY) begin
      acl_push_cmd_o.opcode = OP_ACL_WRITE_RULE;
      acl_push_cmd_o.tag = rule_tag_q;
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
      state_q <= FR_HEAD;
    end else if (beat_take) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_tag_q  <= '0;
      rule_bank_q <= '0;
      rule_row_q  <= '0;
      rule_hi_q   <= '0;
    end else if (rule_save) begin
      rule_tag_q  <= hdr.tag;
      rule_bank_q <= rule_body.bank;
      rule_row_q  <= rule_body.row;
      rule_hi_q   <= rule_body.rule_hi;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_code_q   <= OP_NONE;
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
      err_cpl_q.opcode <= err_code;
      err_cpl_q.status <= err_uncorr ? ST_ECC_ERROR : ST_BAD_COMMAND;
      err_cpl_q.tag    <= err_tag;
      err_cpl_q.epoch  <= epoch_i;
      err_cpl_q.data   <= '0;
    end
  end

  assign err_cpl_valid_o = err_valid_q;
  assign err_cpl_o = err_cpl_q;
  assign idle_o = (state_q == FR_HEAD) && !err_valid_q;
endmodule
