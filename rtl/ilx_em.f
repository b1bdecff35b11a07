// Exact-match block (ilx_em_top) RTL file list: the shared packages and wrappers of
// rtl/common/, then the block's own units; checkers are skipped under SYNTHESIS.
rtl/common/ilx_pkg.sv
rtl/common/ilx_secded_pkg.sv
rtl/common/ilx_ram_pkg.sv
rtl/em/ilx_em_pkg.sv
rtl/common/ilx_secded_enc.sv
rtl/common/ilx_secded_syn.sv
rtl/common/ilx_secded_cor.sv
rtl/common/ilx_ram_1r1w.sv
rtl/common/ilx_ram_sp_ecc.sv
rtl/common/ilx_fifo.sv
rtl/common/ilx_rst_sync.sv
rtl/common/ilx_ecc_evt_reg.sv
rtl/common/ilx_regs_rr_arb.sv
rtl/common/ilx_regs_queue.sv
rtl/common/ilx_cmd_intake.sv
rtl/common/ilx_regs_ecc_log.sv
rtl/common/ilx_regs_counters.sv
rtl/common/ilx_regs_apb_core.sv
rtl/common/ilx_cmd_framer.sv
rtl/common/ilx_slot_gen.sv
rtl/em/ilx_em_hash.sv
rtl/em/ilx_em_pipe.sv
rtl/em/ilx_em_upd_move.sv
rtl/em/ilx_em_upd_search.sv
rtl/em/ilx_em_upd_drain.sv
rtl/em/ilx_em_upd_flush.sv
rtl/em/ilx_em_upd_ports.sv
rtl/em/ilx_em_upd_probe.sv
rtl/em/ilx_em_upd_ctrl.sv
rtl/em/ilx_em_upd.sv
rtl/em/ilx_em_regs_framer.sv
rtl/em/ilx_em_regs_apb.sv
rtl/em/ilx_em_regs.sv
rtl/em/ilx_em_top.sv
rtl/checkers/ilx_fifo_chk.sv
rtl/checkers/ilx_cmd_intake_chk.sv
rtl/checkers/ilx_slot_gen_chk.sv
rtl/checkers/ilx_em_hash_chk.sv
rtl/checkers/ilx_em_pipe_chk.sv
rtl/checkers/ilx_em_upd_chk.sv
rtl/checkers/ilx_em_upd_ports_chk.sv
rtl/checkers/ilx_em_regs_chk.sv
rtl/checkers/ilx_em_top_chk.sv
rtl/checkers/ilx_em_upd_search_chk.sv
rtl/checkers/ilx_em_set_chk.sv
