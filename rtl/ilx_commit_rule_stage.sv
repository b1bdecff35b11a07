// ACL write staging for the rule banks: a queue of DEPTH writes per bank, drained
// through the bank's write port. The rules share one SECDED-protected 1R1W RAM
// (a region per bank); each bank presents its head rule from a register.
module ilx_commit_rule_stage
  import ilx_pkg::*;
#(
    parameter int unsigned BANKS  = DEF_RULES_PER_BUCKET,
    parameter int unsigned DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned RAM_ID = RAM_ID_ACL_STAGE
) (
    input  logic                                           clk,
    input  logic                                           rst_ni,
    // staged write from the command head, one bank at a time
    input  logic         [     BANKS-1:0]                  push_valid_i,
    output logic         [     BANKS-1:0]                  push_ready_o,
    input  logic         [     TAG_W-1:0]                  push_tag_i,
    input  logic         [RULE_ROW_W-1:0]                  push_addr_i,
    input  ilx_rule_t                                      push_data_i,
    // bank write ports: request held until ack
    output logic         [     BANKS-1:0]                  req_valid_o,
    output logic         [     BANKS-1:0][ RULE_ROW_W-1:0] req_addr_o,
    output logic         [     BANKS-1:0][RULE_DATA_W-1:0] req_data_o,
    input  logic         [     BANKS-1:0]                  ack_i,
    // completion of a write now in memory; uncorr: its rule was unreadable here
    output logic         [     BANKS-1:0]                  done_valid_o,
    output logic         [     BANKS-1:0][      TAG_W-1:0] done_tag_o,
    output logic         [     BANKS-1:0]                  done_uncorr_o,
    input  logic         [     BANKS-1:0]                  done_take_i,
    // nothing queued and no completion waiting
    output logic         [     BANKS-1:0]                  empty_o,
    output ilx_ecc_evt_t                                   ecc_evt_o
);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RAM_DEPTH = BANKS * DEPTH;
  localparam int unsigned RAM_AW = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned CHECK_W = secded_check_w(RULE_DATA_W);
  localparam int unsigned CODE_W = RULE_DATA_W + CHECK_W;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [RULE_ROW_W-1:0] addr;
  } meta_t;

  // Per bank: queue pointers, the tag and row of each entry (flops), the head
  // register and the completion of the last write done.
  meta_t meta_q[BANKS][DEPTH];  // staging data: no reset
  logic [PTR_W-1:0] head_q[BANKS];
  logic [PTR_W-1:0] tail_q[BANKS];
  logic [CNT_W-1:0] count_q[BANKS];
  logic [BANKS-1:0] head_loaded_q;  // head_rule_q holds the rule at head_q
  ilx_rule_t head_rule_q[BANKS];  // no reset: qualified by head_loaded_q
  logic [BANKS-1:0] head_uncorr_q;
  logic [BANKS-1:0] done_valid_q;
  logic [TAG_W-1:0] done_tag_q[BANKS];
  logic [BANKS-1:0] done_uncorr_q;
  logic [BANKS-1:0] push;
  logic [BANKS-1:0] pop;
  logic [BANKS-1:0] bypass;
  logic [PTR_W-1:0] head_next[BANKS];
  // RAM ports: one write (the push) and one head refill read a cycle
  logic [BANKS-1:0] rd_need;
  logic [BANKS-1:0] rd_grant;
  logic rd_fire;
  logic [RAM_AW-1:0] rd_addr;
  logic rd_pending_q;  // read issued last cycle: data at the RAM output
  logic [BANKS-1:0] rd_bank_q;  // one-hot: the bank it refills
  logic [RAM_AW-1:0] rd_addr_q;
  logic [BANKS-1:0] rd_return;
  logic wr_en;
  logic [RAM_AW-1:0] wr_addr;
  logic [CODE_W-1:0] wcode;
  logic [CODE_W-1:0] rcode;
  logic [CHECK_W-1:0] rsyndrome;
  logic [RULE_DATA_W-1:0] rdata_fixed;
  logic rdata_corr;
  logic rdata_uncorr;
  ilx_rule_t rd_rule;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // RAM row of entry ptr in the region of a bank.
  function automatic logic [RAM_AW-1:0] ram_row(input int unsigned bank,
                                                input logic [PTR_W-1:0] ptr);
    return RAM_AW'(bank * DEPTH) + RAM_AW'(ptr);
  endfunction

  // Bank-side outputs come from state only (the bank's ack depends on them).
  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      push_ready_o[b] = (32'(count_q[b]) < DEPTH);
      // One write at a time in flight to the bank: the next is presented only
      // once the previous completion has been taken.
      req_valid_o[b] = head_loaded_q[b] && !done_valid_q[b];
      req_addr_o[b] = meta_q[b][head_q[b]].addr;
      req_data_o[b] = head_rule_q[b];
      empty_o[b] = (count_q[b] == '0) && !done_valid_q[b];
      done_valid_o[b] = done_valid_q[b];
      done_tag_o[b] = done_tag_q[b];
      done_uncorr_o[b] = done_uncorr_q[b];
    end
  end

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      push[b] = push_valid_i[b] && push_ready_o[b];
      pop[b] = req_valid_o[b] && ack_i[b];
      // A push with nothing older left in the queue goes straight to the head
      // register (a RAM read in the write cycle would return the old word).
      bypass[b] = push[b] && ((count_q[b] == '0) || ((count_q[b] == CNT_W'(1)) && pop[b]));
      head_next[b] = pop[b] ? ptr_next(head_q[b]) : head_q[b];
      // Refill the head from the RAM: in the pop cycle when an older rule
      // follows, or later while the read port serves another bank.
      rd_need[b] = head_loaded_q[b] ? (pop[b] && (count_q[b] > CNT_W'(1))) :
          ((count_q[b] != '0) && !(rd_pending_q && rd_bank_q[b]));
      rd_return[b] = rd_pending_q && rd_bank_q[b];
    end
  end

  ilx_regs_rr_arb #(
      .NUM_REQ(BANKS)
  ) u_rd_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .request_i(rd_need),
      .advance_i(1'b1),
      .grant_o  (rd_grant)
  );

  assign rd_fire = |rd_need;

  // Read and write rows: the granted refill, and the pushing bank's tail.
  always_comb begin
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (rd_grant[b]) rd_addr = rd_addr | ram_row(b, head_next[b]);
      if (push[b] && !bypass[b]) begin
        wr_en   = 1'b1;
        wr_addr = wr_addr | ram_row(b, tail_q[b]);
      end
    end
  end

  ilx_secded_enc #(
      .DATA_W(RULE_DATA_W)
  ) u_enc (
      .data_i(push_data_i),
      .code_o(wcode)
  );

  ilx_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk    (clk),
      .we_i   (wr_en),
      .waddr_i(wr_addr),
      .wdata_i(wcode),
      .re_i   (rd_fire),
      .raddr_i(rd_addr),
      .rdata_o(rcode)
  );

  ilx_secded_syn #(
      .DATA_W(RULE_DATA_W)
  ) u_syn (
      .code_i    (rcode),
      .syndrome_o(rsyndrome)
  );

  ilx_secded_cor #(
      .DATA_W(RULE_DATA_W)
  ) u_cor (
      .code_i    (rcode),
      .syndrome_i(rsyndrome),
      .data_o    (rdata_fixed),
      .corr_o    (rdata_corr),
      .uncorr_o  (rdata_uncorr)
  );

  // An unreadable rule is written as no rule (valid 0), so the row never
  // matches; its write completes ECC_ERROR.
  always_comb begin
    rd_rule = ilx_rule_t'(rdata_fixed);
    if (rdata_uncorr) rd_rule.valid = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < int'(BANKS); b++) begin
        head_q[b]  <= '0;
        tail_q[b]  <= '0;
        count_q[b] <= '0;
      end
      head_loaded_q <= '0;
      head_uncorr_q <= '0;
      done_valid_q  <= '0;
      done_uncorr_q <= '0;
      rd_pending_q  <= 1'b0;
      rd_bank_q     <= '0;
    end else begin
      for (int b = 0; b < int'(BANKS); b++) begin
        if (push[b]) tail_q[b] <= ptr_next(tail_q[b]);
        if (pop[b]) head_q[b] <= head_next[b];
        if (push[b] != pop[b]) count_q[b] <= push[b] ? count_q[b] + 1'b1 : count_q[b] - 1'b1;
        if (bypass[b]) begin
          head_loaded_q[b] <= 1'b1;
          head_uncorr_q[b] <= 1'b0;
        end else if (rd_return[b]) begin
          head_loaded_q[b] <= 1'b1;
          head_uncorr_q[b] <= rdata_uncorr;
        end else if (pop[b]) begin
          head_loaded_q[b] <= 1'b0;
        end
        if (pop[b]) begin
          done_valid_q[b]  <= 1'b1;
          done_uncorr_q[b] <= head_uncorr_q[b];
        end else if (done_take_i[b]) begin
          done_valid_q[b] <= 1'b0;
        end
      end
      rd_pending_q <= rd_fire;
      rd_bank_q    <= rd_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < int'(BANKS); b++) begin
      if (push[b]) meta_q[b][tail_q[b]] <= '{tag: push_tag_i, addr: push_addr_i};
      if (bypass[b]) head_rule_q[b] <= push_data_i;
      else if (rd_return[b]) head_rule_q[b] <= rd_rule;
      if (pop[b]) done_tag_q[b] <= meta_q[b][head_q[b]].tag;
    end
    if (rd_fire) rd_addr_q <= rd_addr;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o.valid <= rd_pending_q && (rdata_corr || rdata_uncorr);
      if (rd_pending_q) begin
        ecc_evt_o.uncorr <= rdata_uncorr;
        ecc_evt_o.ram_id <= 6'(RAM_ID);
        ecc_evt_o.addr <= ECC_ADDR_W'(rd_addr_q);
        ecc_evt_o.syndrome <= SYNDROME_W'(rsyndrome);
      end
    end
  end
endmodule
