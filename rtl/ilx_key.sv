// Key intake: accept on credit outside reserved cycles, tag the entry epoch,
// count keys in flight per epoch tag, inject probes into update slots.
module ilx_key
  import ilx_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = DEF_OUT_CREDITS
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    // key stream
    input  logic                   key_valid_i,
    output logic                   key_ready_o,
    input  ilx_key_t               key_i,
    // reserved update cycle (ilx_commit)
    input  logic                   commit_key_reserved_i,
    input  logic [EPOCH_W-1:0]     commit_key_epoch_i,
    // probe injection (ilx_lpm_upd)
    input  logic                   upd_key_probe_valid_i,
    output logic                   key_upd_probe_ready_o,
    input  ilx_probe_req_t         upd_key_probe_i,
    // slot into both lookup pipes (registered)
    output ilx_slot_t              key_pipe_slot_o,
    // retire at the result read (ilx_lpm_pipe)
    input  logic                   lpm_key_retire_valid_i,
    input  logic                   lpm_key_retire_tag_i,
    // credit return: a result left the result FIFO
    input  logic                   top_key_credit_return_i,
    // reclamation: some key in flight has an entry epoch older than the current
    output logic                   key_older_inflight_o,
    output logic                   key_accept_o
);
  assign key_ready_o = 1'b0;
  assign key_upd_probe_ready_o = 1'b0;
  assign key_pipe_slot_o = '0;
  assign key_older_inflight_o = 1'b0;
  assign key_accept_o = 1'b0;
endmodule
