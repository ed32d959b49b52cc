formal/lod_biu_skid_formal_checker.sv
formal/lod_issue_ctrl_formal_checker.sv
formal/lod_lsu_sb_formal_checker.sv
formal/lod_mmu_walk_formal_checker.sv
