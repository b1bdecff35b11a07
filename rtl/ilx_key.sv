// Key intake: accept on credit outside reserved cycles, tag the entry epoch,
// count keys in flight per epoch tag, inject probes into update slots.
module ilx_key
  import ilx_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = DEF_OUT_CREDITS
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         init_done_i,
    // key stream
    input  logic                         key_valid_i,
    output logic                         key_ready_o,
    input  ilx_key_t                     key_i,
    // reserved update cycle (ilx_commit)
    input  logic                         commit_key_reserved_i,
    // Only the low bits tag a key; the full epoch is kept by ilx_commit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [EPOCH_W-1:0] commit_key_epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // probe injection (ilx_lpm_upd)
    input  logic                         upd_key_probe_valid_i,
    output logic                         key_upd_probe_ready_o,
    input  ilx_probe_req_t               upd_key_probe_i,
    // slot into both lookup pipes (registered)
    output ilx_slot_t                    key_pipe_slot_o,
    // retire at the result read (ilx_lpm_pipe)
    input  logic                         lpm_key_retire_valid_i,
    input  logic                         lpm_key_retire_tag_i,
    // credit return: a result left the result FIFO
    input  logic                         top_key_credit_return_i,
    // reclamation: some key in flight has an entry epoch older than the current
    output logic                         key_older_inflight_o,
    output logic                         key_accept_o
);

  localparam int unsigned CREDIT_W = $clog2(OUT_CREDITS + 1);
  // Keys in flight never exceed the credits, so the same width holds them.
  localparam int unsigned INFLIGHT_W = CREDIT_W;

  logic                            init_done_q;
  logic           [  CREDIT_W-1:0] credits_q;
  logic           [  CREDIT_W-1:0] credits_d;
  logic                            accept;
  logic                            probe_inject;
  logic           [INFLIGHT_W-1:0] inflight_q   [2];
  logic           [INFLIGHT_W-1:0] inflight_d   [2];
  ilx_slot_kind_e                  slot_kind_q;
  ilx_slot_kind_e                  slot_kind_d;
  logic                            slot_data_en;
  ilx_slot_t                       slot_data_d;
  ilx_slot_t                       slot_data_q;

  // Ready depends only on flops and the reserved-cycle flag from ilx_commit.
  assign key_ready_o = init_done_q & (credits_q != '0) & ~commit_key_reserved_i;
  assign accept = key_valid_i & key_ready_o;
  assign key_accept_o = accept;

  // A probe takes any cycle in which no key is accepted (an update slot).
  assign probe_inject = upd_key_probe_valid_i & ~accept & init_done_q;
  assign key_upd_probe_ready_o = probe_inject;

  always_comb begin
    credits_d = credits_q;
    if (accept && !top_key_credit_return_i) begin
      credits_d = credits_q - 1'b1;
    end else if (!accept && top_key_credit_return_i) begin
      credits_d = credits_q + 1'b1;
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_inflight
    logic tag_inc;
    logic tag_dec;
    assign tag_inc = accept && (commit_key_epoch_i[0] == 1'(t));
    assign tag_dec = lpm_key_retire_valid_i && (lpm_key_retire_tag_i == 1'(t));
    always_comb begin
      inflight_d[t] = inflight_q[t];
      if (tag_inc && !tag_dec) begin
        inflight_d[t] = inflight_q[t] + 1'b1;
      end else if (!tag_inc && tag_dec) begin
        inflight_d[t] = inflight_q[t] - 1'b1;
      end
    end
  end

  // Under the visible-write grant at most two tags are live: the current epoch
  // and the one before it.
  assign key_older_inflight_o = (inflight_q[~commit_key_epoch_i[0]] != '0);

  always_comb begin
    slot_kind_d  = SLOT_EMPTY;
    slot_data_en = 1'b0;
    slot_data_d  = '0;
    if (accept) begin
      slot_kind_d            = SLOT_KEY;
      slot_data_en           = 1'b1;
      slot_data_d.kind       = SLOT_KEY;
      slot_data_d.epoch      = commit_key_epoch_i[RES_EPOCH_W-1:0];
      slot_data_d.key        = key_i;
      slot_data_d.last_level = '0;
    end else if (probe_inject) begin
      slot_kind_d                             = SLOT_PROBE;
      slot_data_en                            = 1'b1;
      slot_data_d.kind                        = SLOT_PROBE;
      slot_data_d.epoch                       = commit_key_epoch_i[RES_EPOCH_W-1:0];
      slot_data_d.key.vrf                     = upd_key_probe_i.vrf;
      slot_data_d.key.af                      = upd_key_probe_i.af;
      slot_data_d.key.dst[ADDR_W-1-:PREFIX_W] = upd_key_probe_i.prefix;
      slot_data_d.last_level                  = upd_key_probe_i.last_level;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      credits_q     <= CREDIT_W'(OUT_CREDITS);
      inflight_q[0] <= '0;
      inflight_q[1] <= '0;
      slot_kind_q   <= SLOT_EMPTY;
    end else begin
      init_done_q   <= init_done_i;
      credits_q     <= credits_d;
      inflight_q[0] <= inflight_d[0];
      inflight_q[1] <= inflight_d[1];
      slot_kind_q   <= slot_kind_d;
    end
  end

  // Slot payload: datapath only, qualified by the reset slot kind.
  always_ff @(posedge clk) begin
    if (slot_data_en) begin
      slot_data_q <= slot_data_d;
    end
  end

  always_comb begin
    key_pipe_slot_o      = slot_data_q;
    key_pipe_slot_o.kind = slot_kind_q;
  end

endmodule
