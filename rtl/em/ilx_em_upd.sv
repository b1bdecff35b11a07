// Exact-match update engine: the command control (ilx_em_upd_ctrl) and the
// breadth-first search with its move sequencer (ilx_em_upd_search).
module ilx_em_upd
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS   = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH = EM_DEF_SEARCH,
    parameter int unsigned WAYS      = EM_DEF_WAYS
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    // commands and completions
    input  logic                               regs_upd_cmd_valid_i,
    output logic                               upd_regs_cmd_ready_o,
    input  ilx_em_cmd_t                        regs_upd_cmd_i,
    output logic                               upd_regs_cpl_valid_o,
    input  logic                               regs_upd_cpl_ready_i,
    output ilx_em_cpl_t                        upd_regs_cpl_o,
    // way ports
    output ilx_em_way_req_t                    upd_pipe_way_req_o   [        WAYS],
    input  logic                               pipe_upd_way_ack_i   [        WAYS],
    input  ilx_em_way_rsp_t                    pipe_upd_way_rsp_i   [        WAYS],
    // engine hash port and seed load
    output ilx_em_hash_req_t                   upd_hash_req_o,
    input  ilx_em_hash_rsp_t                   hash_upd_rsp_i,
    output ilx_em_seed_load_t                  upd_hash_seed_o,
    input  logic                               hash_upd_seed_ready_i,
    input  logic                               hash_upd_seed_done_i,
    input  logic                               hash_init_done_i,
    // state seen by the pipe, slot generator and registers
    output logic              [   EPOCH_W-1:0] upd_epoch_o,
    output ilx_em_filter_t                     upd_pipe_filter_o,
    output logic                               upd_busy_o,
    output logic                               upd_init_done_o,
    output logic              [EM_COUNT_W-1:0] upd_regs_entries_o   [EM_NUM_KINDS]
);
  logic                            ctl_srch_start;
  logic                            ctl_srch_drain;
  ilx_em_entry_t                   ctl_srch_entry;
  ilx_em_rows_t                    ctl_srch_rows;
  ilx_em_entry_t                   ctl_srch_probe     [WAYS];
  logic             [EM_WAY_W-1:0] ctl_srch_drain_way;
  logic             [EM_ROW_W-1:0] ctl_srch_drain_row;
  logic                            srch_ctl_busy;
  logic                            srch_ctl_done;
  ilx_em_status_e                  srch_ctl_status;
  logic             [EM_WAY_W-1:0] srch_ctl_way;
  logic             [EM_ROW_W-1:0] srch_ctl_row;
  logic             [         3:0] srch_ctl_moves;
  logic             [         8:0] srch_ctl_reads;
  logic                            srch_ctl_change;
  ilx_em_way_req_t                 srch_way_req       [WAYS];
  logic                            srch_way_ack       [WAYS];
  ilx_em_hash_req_t                srch_hash_req;

  ilx_em_upd_ctrl #(
      .EM_ROWS(EM_ROWS),
      .WAYS   (WAYS)
  ) u_ctrl (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .regs_upd_cmd_valid_i (regs_upd_cmd_valid_i),
      .upd_regs_cmd_ready_o (upd_regs_cmd_ready_o),
      .regs_upd_cmd_i       (regs_upd_cmd_i),
      .upd_regs_cpl_valid_o (upd_regs_cpl_valid_o),
      .regs_upd_cpl_ready_i (regs_upd_cpl_ready_i),
      .upd_regs_cpl_o       (upd_regs_cpl_o),
      .upd_pipe_way_req_o   (upd_pipe_way_req_o),
      .pipe_upd_way_ack_i   (pipe_upd_way_ack_i),
      .pipe_upd_way_rsp_i   (pipe_upd_way_rsp_i),
      .upd_hash_req_o       (upd_hash_req_o),
      .hash_upd_rsp_i       (hash_upd_rsp_i),
      .upd_hash_seed_o      (upd_hash_seed_o),
      .hash_upd_seed_ready_i(hash_upd_seed_ready_i),
      .hash_upd_seed_done_i (hash_upd_seed_done_i),
      .hash_init_done_i     (hash_init_done_i),
      .upd_epoch_o          (upd_epoch_o),
      .upd_pipe_filter_o    (upd_pipe_filter_o),
      .upd_busy_o           (upd_busy_o),
      .upd_init_done_o      (upd_init_done_o),
      .upd_regs_entries_o   (upd_regs_entries_o),
      .ctl_srch_start_o     (ctl_srch_start),
      .ctl_srch_drain_o     (ctl_srch_drain),
      .ctl_srch_entry_o     (ctl_srch_entry),
      .ctl_srch_rows_o      (ctl_srch_rows),
      .ctl_srch_probe_o     (ctl_srch_probe),
      .ctl_srch_drain_way_o (ctl_srch_drain_way),
      .ctl_srch_drain_row_o (ctl_srch_drain_row),
      .srch_ctl_busy_i      (srch_ctl_busy),
      .srch_ctl_done_i      (srch_ctl_done),
      .srch_ctl_status_i    (srch_ctl_status),
      .srch_ctl_way_i       (srch_ctl_way),
      .srch_ctl_row_i       (srch_ctl_row),
      .srch_ctl_moves_i     (srch_ctl_moves),
      .srch_ctl_reads_i     (srch_ctl_reads),
      .srch_ctl_change_i    (srch_ctl_change),
      .srch_way_req_i       (srch_way_req),
      .srch_way_ack_o       (srch_way_ack),
      .srch_hash_req_i      (srch_hash_req)
  );

  ilx_em_upd_search #(
      .EM_ROWS  (EM_ROWS),
      .EM_SEARCH(EM_SEARCH),
      .WAYS     (WAYS)
  ) u_search (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .ctl_srch_start_i    (ctl_srch_start),
      .ctl_srch_drain_i    (ctl_srch_drain),
      .ctl_srch_entry_i    (ctl_srch_entry),
      .ctl_srch_rows_i     (ctl_srch_rows),
      .ctl_srch_probe_i    (ctl_srch_probe),
      .ctl_srch_drain_way_i(ctl_srch_drain_way),
      .ctl_srch_drain_row_i(ctl_srch_drain_row),
      .srch_ctl_busy_o     (srch_ctl_busy),
      .srch_ctl_done_o     (srch_ctl_done),
      .srch_ctl_status_o   (srch_ctl_status),
      .srch_ctl_way_o      (srch_ctl_way),
      .srch_ctl_row_o      (srch_ctl_row),
      .srch_ctl_moves_o    (srch_ctl_moves),
      .srch_ctl_reads_o    (srch_ctl_reads),
      .srch_ctl_change_o   (srch_ctl_change),
      .srch_way_req_o      (srch_way_req),
      .srch_way_ack_i      (srch_way_ack),
      .srch_way_rsp_i      (pipe_upd_way_rsp_i),
      .srch_hash_req_o     (srch_hash_req),
      .srch_hash_rsp_i     (hash_upd_rsp_i)
  );

endmodule
