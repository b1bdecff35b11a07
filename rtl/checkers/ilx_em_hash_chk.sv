// Assertions for ilx_em_hash: seed load handshake (one at a time, held until taken, done
// once per taken load, within its bound), SEED changes only with done, init, engine port.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_em_hash_chk
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS,
    parameter int unsigned WAYS    = EM_DEF_WAYS
) (
    input logic                              clk,
    input logic                              rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input ilx_em_hash_req_t                  upd_hash_req_i,              // valid, id
    input ilx_em_hash_rsp_t                  hash_upd_rsp_o,              // valid, id
    // verilator lint_on UNUSEDSIGNAL
    input ilx_em_seed_load_t                 upd_hash_seed_i,
    input logic                              hash_upd_seed_ready_o,
    input logic                              hash_upd_seed_done_o,
    input logic                              hash_init_done_o,
    input logic              [EM_SEED_W-1:0] hash_regs_seed_o     [WAYS]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // Expansion: a start cycle, the seed add, 8 warm-up and 3 words per row bit, two add
  // stages and the write; a margin of 8.
  localparam int unsigned LOAD_BOUND = 2 + EM_SEED_WARMUP + EM_WORDS_PER_ROW * $clog2(
      EM_ROWS
  ) + 3 + 8;
  localparam int unsigned INIT_BOUND = WAYS * LOAD_BOUND;
  localparam int unsigned COUNT_W = $clog2(INIT_BOUND + 2);

  logic                              seed_take;
  logic                              load_open_q;
  logic              [ EM_WAY_W-1:0] load_way_q;
  logic              [EM_SEED_W-1:0] load_seed_q;
  logic              [  COUNT_W-1:0] load_cycles_q;
  logic              [  COUNT_W-1:0] init_cycles_q;
  // Last cycle's inputs, kept by flops: Verilator's sampled-value history pauses while
  // an assertion is disabled, so $past right after reset would see stale values.
  // verilator lint_off UNUSEDSIGNAL
  // (read by assertions only, which Verilator's lint does not count)
  logic                              eng_valid_prev_q;
  logic              [EM_NODE_W-1:0] eng_id_prev_q;
  ilx_em_seed_load_t                 seed_load_prev_q;
  logic                              seed_wait_prev_q;  // valid and not ready last cycle
  // verilator lint_on UNUSEDSIGNAL

  assign seed_take = upd_hash_seed_i.valid && hash_upd_seed_ready_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q   <= 1'b0;
      load_way_q    <= '0;
      load_seed_q   <= '0;
      load_cycles_q <= '0;
      init_cycles_q <= '0;
    end else begin
      if (seed_take) begin
        load_open_q   <= 1'b1;
        load_way_q    <= upd_hash_seed_i.way;
        load_seed_q   <= upd_hash_seed_i.seed;
        load_cycles_q <= '0;
      end else if (hash_upd_seed_done_o) begin
        load_open_q <= 1'b0;
      end else if (load_open_q && load_cycles_q != '1) begin
        load_cycles_q <= load_cycles_q + 1'b1;
      end
      if (!hash_init_done_o && init_cycles_q != '1) init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    eng_valid_prev_q <= rst_ni && upd_hash_req_i.valid;
    eng_id_prev_q    <= upd_hash_req_i.id;
    seed_load_prev_q <= upd_hash_seed_i;
    seed_wait_prev_q <= rst_ni && upd_hash_seed_i.valid && !hash_upd_seed_ready_o;
  end

  // Seed load handshake.
  m_seed_held :
  assert property (upd_hash_seed_i.valid && !hash_upd_seed_ready_o |=>
                   upd_hash_seed_i.valid && $stable(
      upd_hash_seed_i
  ));
  m_seed_way :
  assert property (upd_hash_seed_i.valid |-> upd_hash_seed_i.way < EM_WAY_W'(WAYS));
  a_one_load :
  assert property (seed_take |-> !load_open_q);
  a_ready_low_loading :
  assert property (load_open_q |-> !hash_upd_seed_ready_o);
  a_ready_after_init :
  assert property (hash_upd_seed_ready_o |-> hash_init_done_o);
  a_done_after_take :
  assert property (hash_upd_seed_done_o |-> load_open_q);
  a_done_pulse :
  assert property (hash_upd_seed_done_o |=> !hash_upd_seed_done_o);
  a_load_bound :
  assert property (load_open_q |-> load_cycles_q < COUNT_W'(LOAD_BOUND));

  // Init: the reset seeds are expanded within the bound; done stays until reset.
  a_init_bound :
  assert property (!hash_init_done_o |-> init_cycles_q < COUNT_W'(INIT_BOUND));
  a_init_stays :
  assert property (hash_init_done_o |=> hash_init_done_o);

  // SEED[w] changes only with the done of a load of way w, to the seed taken.
  for (genvar w = 0; w < WAYS; w++) begin : g_seed
    logic [EM_SEED_W-1:0] seed_prev_q;
    always_ff @(posedge clk) seed_prev_q <= hash_regs_seed_o[w];
    a_seed_changes_with_done :
    assert property (hash_regs_seed_o[w] != seed_prev_q |->
                     hash_upd_seed_done_o && load_way_q == EM_WAY_W'(w));
    a_seed_at_done :
    assert property (hash_upd_seed_done_o && load_way_q == EM_WAY_W'(w) |->
                     hash_regs_seed_o[w] == load_seed_q);
  end

  // Engine port: a response exactly one cycle after each request, with its id.
  a_eng_rsp_valid :
  assert property (hash_upd_rsp_o.valid == eng_valid_prev_q);
  a_eng_rsp_id :
  assert property (hash_upd_rsp_o.valid |-> hash_upd_rsp_o.id == eng_id_prev_q);
endmodule

bind ilx_em_hash ilx_em_hash_chk #(
    .EM_ROWS(EM_ROWS),
    .WAYS   (WAYS)
) u_em_hash_chk (.*);
`endif
