// One ACL cut level: bank read (c1), SECDED correct (c2), field extract and
// child row (c3). A slot that does not read the bank lets the write port in.
module ilx_acl_cut_stage
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
#(
    parameter  int unsigned LEVEL     = 0,
    parameter  int unsigned CUT_DEPTH = DEF_CUT_DEPTH,
    localparam int unsigned CUT_AW    = $clog2(CUT_DEPTH),
    localparam int unsigned CHECK_W   = secded_check_w(CUT_DATA_W)
) (
    input  logic             clk,
    input  logic             rst_ni,
    // walk entering this level (its c1 cycle)
    input  ilx_acl_walk_t    walk_c1_i,
    input  ilx_acl_key_t     key_c1_i,
    // walk leaving this level, registered: the next level's c1
    output ilx_acl_walk_t    walk_o,
    output ilx_acl_key_t     key_o,
    // write port
    input  ilx_cut_upd_req_t commit_acl_cut_req_i,
    output logic             acl_commit_cut_ack_o,
    output ilx_ecc_evt_t     ecc_evt_o
);
  localparam bit LAST_LEVEL = (LEVEL == CUT_LEVELS - 1);

  // c1: bank access
  logic                                   read_c1;
  logic                                   write_c1;
  logic          [            CUT_AW-1:0] addr_c1;
  logic          [CUT_DATA_W+CHECK_W-1:0] rcode_c2;
  logic          [           CHECK_W-1:0] rsyndrome_c2;

  // c2: correction
  ilx_acl_walk_e                          kind_c2_q;
  ilx_acl_walk_t                          walk_c2_q;
  ilx_acl_key_t                           key_c2_q;
  logic                                   read_c2_q;
  logic          [            CUT_AW-1:0] addr_c2_q;
  ilx_cut_node_t                          node_c2;
  logic                                   corr_c2;
  logic                                   uncorr_c2;

  // c3: decide
  ilx_acl_walk_e                          kind_c3_q;
  ilx_acl_walk_t                          walk_c3_q;
  ilx_acl_key_t                           key_c3_q;
  ilx_cut_node_t                          node_c3_q;
  logic                                   uncorr_c3_q;
  ilx_acl_walk_t                          walk_c3_next;
  logic          [        CUT_MAX_BITS:0] bits_a_c3;
  logic          [        CUT_MAX_BITS:0] bits_b_c3;
  logic          [         CUT_PTR_W-1:0] index_c3;

  ilx_acl_walk_e                          kind_out_q;
  ilx_acl_walk_t                          walk_out_q;
  ilx_acl_key_t                           key_out_q;
  ilx_ecc_evt_t                           ecc_evt_q;

  // A bank is read only by a key whose walk reaches it; every other slot is
  // free for the pending write, acked in this access cycle.
  assign read_c1 = (walk_c1_i.kind == WALK_CUT);
  assign write_c1 = !read_c1 && commit_acl_cut_req_i.valid;
  assign addr_c1 = read_c1 ? walk_c1_i.row[CUT_AW-1:0] : commit_acl_cut_req_i.addr[CUT_AW-1:0];
  assign acl_commit_cut_ack_o = write_c1;

  ilx_ram_sp_ecc #(
      .DEPTH (CUT_DEPTH),
      .DATA_W(CUT_DATA_W)
  ) u_bank (
      .clk        (clk),
      .ce_i       (read_c1 | write_c1),
      .we_i       (write_c1),
      .addr_i     (addr_c1),
      .wdata_i    (commit_acl_cut_req_i.data),
      .rcode_o    (rcode_c2),
      .rsyndrome_o(rsyndrome_c2)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_c2_q <= WALK_IDLE;
      read_c2_q <= 1'b0;
    end else begin
      kind_c2_q <= walk_c1_i.kind;
      read_c2_q <= read_c1;
    end
  end

  // Key and walk data only matter for a key slot.
  always_ff @(posedge clk) begin
    if (walk_c1_i.kind != WALK_IDLE) begin
      walk_c2_q <= walk_c1_i;
      key_c2_q  <= key_c1_i;
    end
    if (read_c1) begin
      addr_c2_q <= addr_c1;
    end
  end

  ilx_secded_cor #(
      .DATA_W(CUT_DATA_W)
  ) u_cor (
      .code_i    (rcode_c2),
      .syndrome_i(rsyndrome_c2),
      .data_o    (node_c2),
      .corr_o    (corr_c2),
      .uncorr_o  (uncorr_c2)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_c3_q <= WALK_IDLE;
      ecc_evt_q <= '0;
    end else begin
      kind_c3_q          <= kind_c2_q;
      ecc_evt_q.valid    <= read_c2_q && (corr_c2 || uncorr_c2);
      ecc_evt_q.uncorr   <= uncorr_c2;
      ecc_evt_q.ram_id   <= 6'(RAM_ID_CUT0 + LEVEL);
      ecc_evt_q.addr     <= ECC_ADDR_W'(addr_c2_q);
      ecc_evt_q.syndrome <= SYNDROME_W'(rsyndrome_c2);
    end
  end

  always_ff @(posedge clk) begin
    if (kind_c2_q != WALK_IDLE) begin
      walk_c3_q <= walk_c2_q;
      key_c3_q  <= key_c2_q;
    end
    if (read_c2_q) begin
      node_c3_q   <= node_c2;
      uncorr_c3_q <= uncorr_c2;
    end
  end

  // Cut bits: value[lsb +: nbits] of the right-aligned field; bits past the
  // field's width read as 0.
  // verilator lint_off UNUSEDSIGNAL
  // Only the low bits of the shifted field are taken, and af is no cut field.
  function automatic logic [CUT_MAX_BITS:0] cut_bits(input ilx_acl_field_e field,
                                                     input logic [6:0] lsb, input logic [2:0] nbits,
                                                     input ilx_acl_key_t key);
    logic [ADDR_W-1:0] value;
    logic [ADDR_W-1:0] shifted;
    logic [CUT_MAX_BITS:0] mask;
    case (field)
      ACL_FIELD_SRC:   value = ADDR_W'(key.src);
      ACL_FIELD_DST:   value = key.dst;
      ACL_FIELD_SPORT: value = ADDR_W'(key.sport);
      ACL_FIELD_DPORT: value = ADDR_W'(key.dport);
      ACL_FIELD_PROTO: value = ADDR_W'(key.proto);
      ACL_FIELD_DSCP:  value = ADDR_W'(key.dscp);
      ACL_FIELD_FLAGS: value = ADDR_W'(key.tcp_flags);
      default:         value = '0;
    endcase
    shifted = value >> lsb;
    mask = (CUT_MAX_BITS + 1)'((8'd1 << nbits) - 8'd1);
    return shifted[CUT_MAX_BITS:0] & mask;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign bits_a_c3 = cut_bits(node_c3_q.field_a, node_c3_q.lsb_a, node_c3_q.nbits_a, key_c3_q);
  assign bits_b_c3 = cut_bits(node_c3_q.field_b, node_c3_q.lsb_b, node_c3_q.nbits_b, key_c3_q);
  assign index_c3  = (CUT_PTR_W'(bits_a_c3) << node_c3_q.nbits_b) | CUT_PTR_W'(bits_b_c3);

  always_comb begin
    walk_c3_next      = walk_c3_q;
    walk_c3_next.kind = kind_c3_q;
    if (kind_c3_q == WALK_CUT) begin
      if (uncorr_c3_q) begin
        walk_c3_next.kind = WALK_ECC;
      end else begin
        case (node_c3_q.kind)
          ACL_KIND_CUT: begin
            // The last level has no cut bank below it: its cut names the
            // bucket directly, a block of rule rows at child_base.
            if (LAST_LEVEL) begin
              walk_c3_next.kind = WALK_LEAF;
              walk_c3_next.row  = CUT_PTR_W'(node_c3_q.child_base[RULE_ROW_W-1:0]) | index_c3;
            end else begin
              walk_c3_next.kind = WALK_CUT;
              walk_c3_next.row  = node_c3_q.child_base | index_c3;
            end
          end
          ACL_KIND_LEAF: begin
            walk_c3_next.kind = WALK_LEAF;
            walk_c3_next.row  = CUT_PTR_W'(node_c3_q.child_base[RULE_ROW_W-1:0]);
          end
          default: walk_c3_next.kind = WALK_MISS;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_out_q <= WALK_IDLE;
    end else begin
      kind_out_q <= walk_c3_next.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_c3_q != WALK_IDLE) begin
      walk_out_q <= walk_c3_next;
      key_out_q  <= key_c3_q;
    end
  end

  // The registered kind is the only reset part of the walk.
  always_comb begin
    walk_o      = walk_out_q;
    walk_o.kind = kind_out_q;
  end
  assign key_o     = key_out_q;
  assign ecc_evt_o = ecc_evt_q;

endmodule
