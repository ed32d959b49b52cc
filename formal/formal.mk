# Formal proofs with SymbiYosys; included from the top Makefile
FORMAL_DIR := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_RUNS := skid issue_ctrl biu_handshake biu_order lsu_sb_small lsu_sb_full \
               mmu_walk_safety mmu_walk_progress lsu_prefetch

formal_sby_skid := lod_biu_skid.sby
formal_sby_issue_ctrl := lod_issue_ctrl.sby
formal_sby_biu_handshake := lod_biu.sby handshake
formal_sby_biu_order := lod_biu.sby order
formal_sby_lsu_sb_small := lod_lsu_sb.sby small
formal_sby_lsu_sb_full := lod_lsu_sb.sby full
formal_sby_mmu_walk_safety := lod_mmu_walk.sby safety
formal_sby_mmu_walk_progress := lod_mmu_walk.sby progress
formal_sby_lsu_prefetch := lod_lsu_prefetch.sby

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

# Every run must end in PASS; sby exits non-zero on FAIL, UNKNOWN, ERROR or TIMEOUT
formal: $(addprefix formal-,$(FORMAL_RUNS))

$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && sby -f -d $(FORMAL_BUILD)/$* $(formal_sby_$*)
