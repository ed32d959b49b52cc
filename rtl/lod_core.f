rtl/lod_pkg.sv
rtl/lod_commit_pkg.sv
rtl/lod_issue_pkg.sv
rtl/lod_ram_sp.sv
rtl/lod_fetch_itlb.sv
rtl/lod_fetch_icache.sv
rtl/lod_fetch_queue.sv
rtl/lod_fetch_tlc.sv
rtl/lod_fetch_refill.sv
rtl/lod_fetch_check.sv
rtl/lod_fetch_lookup.sv
rtl/lod_fetch_correct.sv
rtl/lod_fetch.sv
rtl/lod_bpu_pkg.sv
rtl/lod_bpu_ras.sv
rtl/lod_bpu_nfp.sv
rtl/lod_bpu_arrays.sv
rtl/lod_bpu_update.sv
rtl/lod_bpu_profile.sv
rtl/lod_bpu.sv
rtl/lod_gdec_vector_pkg.sv
rtl/lod_gdec_vector_decode.sv
rtl/lod_gdec_vector.sv
rtl/lod_gdec_expand.sv
rtl/lod_gdec_decode.sv
rtl/lod_gdec_align.sv
rtl/lod_gdec.sv
rtl/lod_ndec_uop.sv
rtl/lod_ndec.sv
rtl/lod_issue_regfile.sv
rtl/lod_issue_scoreboard.sv
rtl/lod_issue_ctrl.sv
rtl/lod_issue_wb.sv
rtl/lod_issue_wr.sv
rtl/lod_issue_operands.sv
rtl/lod_issue_bypass.sv
rtl/lod_issue.sv
rtl/lod_int_alu.sv
rtl/lod_int_mul.sv
rtl/lod_int_div.sv
rtl/lod_int.sv
rtl/lod_fpu_pkg.sv
rtl/lod_fpu_lzc.sv
rtl/lod_fpu_csa_tree.sv
rtl/lod_fpu_unpack.sv
rtl/lod_fpu_round.sv
rtl/lod_fpu_misc.sv
rtl/lod_fpu_to_int.sv
rtl/lod_fpu_special.sv
rtl/lod_fpu_prepare.sv
rtl/lod_fpu_align.sv
rtl/lod_fpu_add.sv
rtl/lod_fpu_pipe.sv
rtl/lod_fpu_divsqrt.sv
rtl/lod_fpu.sv
rtl/lod_lsu_pkg.sv
rtl/lod_lsu_dtlb.sv
rtl/lod_lsu_translate.sv
rtl/lod_lsu_sb.sv
rtl/lod_lsu_arrays.sv
rtl/lod_lsu_miss.sv
rtl/lod_lsu_victim.sv
rtl/lod_lsu_fill_pkg.sv
rtl/lod_lsu_fill_select.sv
rtl/lod_lsu_fill_read.sv
rtl/lod_lsu_fill_drive.sv
rtl/lod_lsu_fill.sv
rtl/lod_lsu_alias.sv
rtl/lod_lsu_rsc.sv
rtl/lod_lsu_pending.sv
rtl/lod_lsu_prefetch_table.sv
rtl/lod_lsu_prefetch_queue.sv
rtl/lod_lsu_prefetch.sv
rtl/lod_lsu_pipe.sv
rtl/lod_lsu_write.sv
rtl/lod_lsu.sv
rtl/lod_mmu_walk.sv
rtl/lod_mmu_l2tlb.sv
rtl/lod_mmu.sv
rtl/lod_commit_csr.sv
rtl/lod_commit_timer.sv
rtl/lod_commit_dbt.sv
rtl/lod_commit_trap.sv
rtl/lod_commit_checkpoint.sv
rtl/lod_commit_decide.sv
rtl/lod_commit_seq.sv
rtl/lod_commit.sv
rtl/lod_runahead.sv
rtl/lod_biu_skid.sv
rtl/lod_biu.sv
rtl/lod_core.sv
