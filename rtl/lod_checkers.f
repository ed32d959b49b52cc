rtl/lod_mmu_checker.sv
rtl/lod_biu_checker.sv
rtl/lod_axi_checker.sv
rtl/lod_commit_checker.sv
rtl/lod_runahead_checker.sv
rtl/lod_fetch_checker.sv
rtl/lod_fetch_queue_checker.sv
rtl/lod_bpu_checker.sv
rtl/lod_fpu_checker.sv
rtl/lod_gdec_checker.sv
rtl/lod_ndec_checker.sv
rtl/lod_issue_checker.sv
rtl/lod_int_checker.sv
rtl/lod_lsu_checker.sv
rtl/lod_core_checker.sv
rtl/lod_lsu_prefetch_checker.sv
rtl/lod_gdec_vector_checker.sv
