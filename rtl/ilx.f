// Ilex-LPM RTL file list: packages first, then units; checkers are skipped under SYNTHESIS.
rtl/common/ilx_pkg.sv
rtl/common/ilx_secded_pkg.sv
rtl/common/ilx_ram_pkg.sv
rtl/ilx_acl_pipe_pkg.sv
rtl/ilx_alloc_pkg.sv
rtl/ilx_lpm_pkg.sv
rtl/ilx_lpm_upd_pkg.sv
rtl/ilx_acl_bucket.sv
rtl/ilx_acl_cut_stage.sv
rtl/ilx_acl_pipe.sv
rtl/ilx_acl_prio_sel.sv
rtl/ilx_acl_rule_match.sv
rtl/ilx_alloc.sv
rtl/ilx_alloc_acl_pend.sv
rtl/ilx_alloc_dfl.sv
rtl/ilx_alloc_pool.sv
rtl/ilx_alloc_pool_sb.sv
rtl/ilx_commit.sv
rtl/ilx_commit_rule_stage.sv
rtl/ilx_commit_stage.sv
rtl/common/ilx_ecc_evt_reg.sv
rtl/common/ilx_fifo.sv
rtl/ilx_key.sv
rtl/ilx_lpm_node_stage.sv
rtl/ilx_lpm_pipe.sv
rtl/ilx_lpm_result_stage.sv
rtl/ilx_lpm_upd.sv
rtl/ilx_lpm_upd_ctrl.sv
rtl/ilx_lpm_upd_node_copy.sv
rtl/ilx_lpm_upd_plan.sv
rtl/ilx_lpm_upd_pools.sv
rtl/ilx_lpm_upd_probe.sv
rtl/ilx_lpm_upd_result_copy.sv
rtl/ilx_lpm_upd_scratch.sv
rtl/ilx_lpm_upd_walk.sv
rtl/ilx_lpm_vrf_stage.sv
rtl/common/ilx_ram_1r1w.sv
rtl/common/ilx_ram_sp_ecc.sv
rtl/ilx_regs.sv
rtl/common/ilx_regs_apb_core.sv
rtl/ilx_regs_apb.sv
rtl/common/ilx_regs_counters.sv
rtl/ilx_regs_cpl_merge.sv
rtl/common/ilx_regs_ecc_log.sv
rtl/common/ilx_cmd_framer.sv
rtl/ilx_regs_framer.sv
rtl/common/ilx_regs_queue.sv
rtl/common/ilx_cmd_intake.sv
rtl/common/ilx_regs_rr_arb.sv
rtl/common/ilx_rst_sync.sv
rtl/common/ilx_secded_cor.sv
rtl/common/ilx_secded_enc.sv
rtl/common/ilx_secded_syn.sv
rtl/common/ilx_slot_gen.sv
rtl/ilx_top.sv
rtl/checkers/ilx_acl_bucket_chk.sv
rtl/checkers/ilx_acl_pipe_chk.sv
rtl/checkers/ilx_alloc_chk.sv
rtl/checkers/ilx_alloc_acl_pend_chk.sv
rtl/checkers/ilx_alloc_dfl_chk.sv
rtl/checkers/ilx_alloc_pool_chk.sv
rtl/checkers/ilx_commit_chk.sv
rtl/checkers/ilx_commit_rule_stage_chk.sv
rtl/checkers/ilx_fifo_chk.sv
rtl/checkers/ilx_cmd_intake_chk.sv
rtl/checkers/ilx_key_chk.sv
rtl/checkers/ilx_lpm_pipe_chk.sv
rtl/checkers/ilx_lpm_upd_chk.sv
rtl/checkers/ilx_regs_chk.sv
rtl/checkers/ilx_slot_gen_chk.sv
rtl/checkers/ilx_top_chk.sv
