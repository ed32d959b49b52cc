# Unit testbenches: FPU, vector FP and integer lanes, native decoder and the native reference model.
# Each run writes build/results/NAME.result (PASS or FAIL) and NAME.log.

ifndef sim_run
include tools/tools.mk
endif

BUILD ?= build
UNIT_BUILD := $(BUILD)/unit
UNIT_RESULTS := $(BUILD)/results

# Each unit's files and checker, taken in order from the design's own lists
UNIT_DESIGN_FILES := $(shell cat rtl/lod_core.f rtl/lod_checkers.f 2>/dev/null)
FPU_RTL_FILES ?= $(filter rtl/lod_pkg.sv rtl/lod_fpu%,$(UNIT_DESIGN_FILES))
NDEC_RTL_FILES ?= $(filter rtl/lod_pkg.sv rtl/lod_ndec%,$(UNIT_DESIGN_FILES))
MMU_RTL_FILES ?= $(filter rtl/lod_pkg.sv rtl/lod_ram_sp.sv rtl/lod_mmu%,$(UNIT_DESIGN_FILES)) \
  formal/lod_mmu_walk_formal_checker.sv
LSU_ALIAS_RTL_FILES ?= $(filter rtl/lod_pkg.sv rtl/lod_lsu_pkg.sv rtl/lod_lsu_alias.sv,$(UNIT_DESIGN_FILES))
NATIVE_MODEL_LIST := dv/model/lod_model.f

UNIT_FPU_SEEDS ?= 1 2 3
UNIT_FPU_RANDOM ?= 15000
UNIT_NDEC_SEEDS ?= 1 2 3 4
UNIT_NDEC_STREAMS ?= 1000

UNIT_FPU_RUNS := $(addprefix unit-fpu-s,$(UNIT_FPU_SEEDS))
UNIT_NDEC_RUNS := $(addprefix unit-ndec-s,$(UNIT_NDEC_SEEDS))
UNIT_MODEL_RUNS := unit-model
UNIT_MMU_RUNS := unit-mmu
UNIT_LSU_RUNS := unit-lsu-alias

# PASS needs a zero exit status and TEST PASSED as the last line of the log
unit_verdict = status=$$?; \
	if [ $$status -eq 0 ] && [ "$$(grep -v '^$$' $(UNIT_RESULTS)/$(1).log | tail -n 1)" = "TEST PASSED" ]; then \
	  echo PASS > $(UNIT_RESULTS)/$(1).result; \
	else \
	  echo FAIL > $(UNIT_RESULTS)/$(1).result; echo "$(1): FAIL (see $(UNIT_RESULTS)/$(1).log)"; exit 1; \
	fi

.PHONY: test-unit test-unit-fpu test-unit-ndec test-unit-model test-unit-mmu test-unit-lsu
.PHONY: $(UNIT_FPU_RUNS) $(UNIT_NDEC_RUNS) $(UNIT_MODEL_RUNS) $(UNIT_MMU_RUNS) $(UNIT_LSU_RUNS)

test-unit: test-unit-fpu test-unit-ndec test-unit-model test-unit-mmu test-unit-lsu
test-unit-lsu: $(UNIT_LSU_RUNS)
test-unit-mmu: $(UNIT_MMU_RUNS)
test-unit-fpu: $(UNIT_FPU_RUNS)
test-unit-ndec: $(UNIT_NDEC_RUNS)
test-unit-model: $(UNIT_MODEL_RUNS)

test: test-unit

# FPU: vectors from the SoftFloat reference, directed corners with the first seed
$(UNIT_FPU_RUNS): unit-fpu-s%:
	@mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD)/fpu
	@{ python3 dv/unit/fpu/fpu_vectors.py --seed $* --random $(UNIT_FPU_RANDOM) $(if $(filter 1,$*),--directed) \
	    --output $(UNIT_BUILD)/fpu/seed$*.vec && \
	  $(call sim_run,$(FPU_RTL_FILES) dv/unit/fpu/lod_fpu_tb.sv +vectors=$(UNIT_BUILD)/fpu/seed$*.vec,lod_fpu_tb,$*); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Native decoder against the reference decoder
$(UNIT_NDEC_RUNS): unit-ndec-s%:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,$(NDEC_RTL_FILES) dv/model/lod_native_pkg.sv dv/unit/ndec/lod_ndec_tb.sv \
	    +streams=$(UNIT_NDEC_STREAMS) +seed=$*,lod_ndec_tb,$*); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Reference model self-tests
unit-model:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,-f $(NATIVE_MODEL_LIST) dv/unit/model/lod_model_tb.sv,lod_model_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Page walker: directed walks, bitmap reads, protection and restarts
unit-mmu:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,$(MMU_RTL_FILES) dv/unit/mmu/lod_mmu_tb.sv,lod_mmu_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Profiling counters against the specification's counting rules
UNIT_BPU_RUNS := unit-bpu-profile unit-bpu-ras
.PHONY: test-unit-bpu $(UNIT_BPU_RUNS)
test-unit: test-unit-bpu
test-unit-bpu: $(UNIT_BPU_RUNS)

unit-bpu-profile:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,rtl/lod_pkg.sv rtl/lod_bpu_pkg.sv rtl/lod_bpu_profile.sv dv/unit/bpu/lod_bpu_profile_tb.sv,lod_bpu_profile_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Return stack against a program-order model with wrong paths, flushes,
# rollbacks and runahead
unit-bpu-ras:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,rtl/lod_pkg.sv rtl/lod_bpu_pkg.sv rtl/lod_bpu_ras.sv dv/unit/bpu/lod_bpu_ras_tb.sv,lod_bpu_ras_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Alias table against a program-order model
unit-lsu-alias:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,$(LSU_ALIAS_RTL_FILES) dv/unit/lsu/lod_lsu_alias_tb.sv,lod_lsu_alias_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# ITLB: misses, fills and the fault record
FETCH_ITLB_RTL_FILES ?= rtl/lod_pkg.sv rtl/lod_fetch_itlb.sv
# Lookup refill engine with its bound checker: random misses, flushes, resets,
# errors and bus timing against a bucket memory that changes at every flush
FETCH_REFILL_RTL_FILES ?= rtl/lod_pkg.sv rtl/lod_fetch_refill.sv rtl/lod_fetch_refill_checker.sv
UNIT_FETCH_RUNS := unit-fetch-itlb unit-fetch-refill
.PHONY: test-unit-fetch $(UNIT_FETCH_RUNS)
test-unit: test-unit-fetch
test-unit-fetch: $(UNIT_FETCH_RUNS)

unit-fetch-itlb:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,$(FETCH_ITLB_RTL_FILES) dv/unit/fetch/lod_fetch_itlb_tb.sv,lod_fetch_itlb_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Vector FP lanes: part vectors from the SoftFloat reference, every instruction
# at every SEW and rounding mode with the first seed; the second seed starts
# the unit from random flop values, and the third kills and holds far more
# often
VPU_FP_RTL_FILES ?= $(filter-out rtl/lod_fpu.sv rtl/lod_fpu_checker.sv,$(filter rtl/lod_pkg.sv rtl/lod_fpu%,$(UNIT_DESIGN_FILES))) \
  -f rtl/lod_vpu_fp.f -f rtl/lod_vpu_fp_checkers.f
UNIT_VPU_FP_SEEDS ?= 1 2 3
UNIT_VPU_FP_RANDOM ?= 6000
UNIT_VPU_FP_DIRECTED ?= 6
UNIT_VPU_FP_RUNS := $(addprefix unit-vpu-fp-s,$(UNIT_VPU_FP_SEEDS))
unit_vpu_fp_knobs = $(if $(filter 3,$(1)),+kill=40 +hold=150 +wait=400)

.PHONY: test-unit-vpu-fp $(UNIT_VPU_FP_RUNS)
test-unit: test-unit-vpu-fp
test-unit-vpu-fp: $(UNIT_VPU_FP_RUNS)

$(UNIT_VPU_FP_RUNS): unit-vpu-fp-s%:
	@mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD)/vpu_fp
	@{ python3 dv/unit/vpu_fp/vpu_fp_vectors.py --seed $* --random $(UNIT_VPU_FP_RANDOM) \
	    $(if $(filter 1,$*),--directed $(UNIT_VPU_FP_DIRECTED)) --output $(UNIT_BUILD)/vpu_fp/seed$*.vec \
	    --names $(UNIT_BUILD)/vpu_fp/seed$*.names --decode $(UNIT_BUILD)/vpu_fp/seed$*.decode && \
	  $(if $(filter 2,$*),$(call sim_run_random,$(VPU_FP_RTL_FILES) dv/unit/vpu_fp/lod_vpu_fp_tb.sv \
	    +vectors=$(UNIT_BUILD)/vpu_fp/seed$*.vec +names=$(UNIT_BUILD)/vpu_fp/seed$*.names \
	    +decode=$(UNIT_BUILD)/vpu_fp/seed$*.decode,lod_vpu_fp_tb,$*,lod_vpu_fp), \
	  $(call sim_run,$(VPU_FP_RTL_FILES) dv/unit/vpu_fp/lod_vpu_fp_tb.sv +vectors=$(UNIT_BUILD)/vpu_fp/seed$*.vec \
	    +names=$(UNIT_BUILD)/vpu_fp/seed$*.names +decode=$(UNIT_BUILD)/vpu_fp/seed$*.decode \
	    $(call unit_vpu_fp_knobs,$*),lod_vpu_fp_tb,$*)); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Vector integer lanes against the reference simulator. The cases and Spike's
# results are kept in the build folder and made again when the generator changes.
VPU_INT_RTL_FILES ?= rtl/lod_pkg.sv -f rtl/lod_vpu_int.f -f rtl/lod_vpu_int_checkers.f
UNIT_VPU_INT_SEEDS ?= 1 2 3
UNIT_VPU_INT_RANDOM ?= 1500
UNIT_VPU_INT_RUNS := $(addprefix unit-vpu-int-s,$(UNIT_VPU_INT_SEEDS))
VPU_INT_ORACLE := dv/unit/vpu_int/vpu_int_oracle.py
vpu_int_vectors = $(UNIT_BUILD)/vpu_int/seed$(1)-r$(UNIT_VPU_INT_RANDOM).vec
.PHONY: test-unit-vpu-int $(UNIT_VPU_INT_RUNS)
test-unit: test-unit-vpu-int
test-unit-vpu-int: $(UNIT_VPU_INT_RUNS)

$(UNIT_VPU_INT_RUNS): unit-vpu-int-s%:
	@mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD)/vpu_int
	@{ { [ $(call vpu_int_vectors,$*) -nt $(VPU_INT_ORACLE) ] || \
	    python3 $(VPU_INT_ORACLE) --seed $* --random $(UNIT_VPU_INT_RANDOM) --output $(call vpu_int_vectors,$*); } && \
	  $(call sim_run,$(VPU_INT_RTL_FILES) dv/unit/vpu_int/lod_vpu_int_tb.sv +vectors=$(call vpu_int_vectors,$*),lod_vpu_int_tb,$*); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

unit-fetch-refill:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(call sim_run,$(FETCH_REFILL_RTL_FILES) dv/unit/fetch/lod_fetch_refill_tb.sv,lod_fetch_refill_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Guest decoder's vector front: legality from the reference simulator, parts
# from the cracking model
VCRACK_RTL_FILES ?= rtl/lod_pkg.sv -f rtl/lod_gdec_vector.f rtl/lod_gdec_vector_checker.sv
UNIT_VCRACK_SEEDS ?= 1 2 3
UNIT_VCRACK_CASES ?= 4000
UNIT_VCRACK_RUNS := $(addprefix unit-vcrack-s,$(UNIT_VCRACK_SEEDS))
.PHONY: test-unit-vcrack $(UNIT_VCRACK_RUNS)
test-unit: test-unit-vcrack
test-unit-vcrack: $(UNIT_VCRACK_RUNS)

$(UNIT_VCRACK_RUNS): unit-vcrack-s%:
	@mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD)/vcrack
	@{ python3 -B dv/unit/vcrack/vcrack_vectors.py --seed $* --count $(UNIT_VCRACK_CASES) \
	    --folder $(UNIT_BUILD)/vcrack --output $(UNIT_BUILD)/vcrack/seed$*.vec && \
	  $(call sim_run,$(VCRACK_RTL_FILES) dv/unit/vcrack/lod_gdec_vector_tb.sv \
	    +vectors=$(UNIT_BUILD)/vcrack/seed$*.vec +seed=$*,lod_gdec_vector_tb,$*); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Set-length sweep: vsetvli x0, x0 from every decoder vtype to every vtypei,
# vsetvl x0, x0 from every decoder vtype and vsetivli beside them, with the
# vtype after each from the reference simulator
.PHONY: unit-vcrack-setvl
test-unit-vcrack: unit-vcrack-setvl
unit-vcrack-setvl:
	@mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD)/vcrack
	@{ python3 -B dv/unit/vcrack/vcrack_vectors.py --sweep --folder $(UNIT_BUILD)/vcrack \
	    --output $(UNIT_BUILD)/vcrack/setvl.vec && \
	  $(call sim_run,$(VCRACK_RTL_FILES) dv/unit/vcrack/lod_gdec_vector_tb.sv \
	    +vectors=$(UNIT_BUILD)/vcrack/setvl.vec +seed=1,lod_gdec_vector_tb,1); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)

# Vector register file, write register, shadow copy and bypass against the
# bench's own model; the last seed starts the file from a random state
VPU_REGS_RTL_FILES ?= rtl/lod_pkg.sv -f rtl/lod_vpu_regs.f rtl/lod_vpu_regs_checker.sv
UNIT_VPU_REGS_SEEDS ?= 1 2 3
UNIT_VPU_REGS_CYCLES ?= 20000
UNIT_VPU_REGS_RUNS := $(addprefix unit-vpu-regs-s,$(UNIT_VPU_REGS_SEEDS))
.PHONY: test-unit-vpu-regs $(UNIT_VPU_REGS_RUNS)
test-unit: test-unit-vpu-regs
test-unit-vpu-regs: $(UNIT_VPU_REGS_RUNS)

$(UNIT_VPU_REGS_RUNS): unit-vpu-regs-s%:
	@mkdir -p $(UNIT_RESULTS)
	@{ $(if $(filter $(lastword $(UNIT_VPU_REGS_SEEDS)),$*), \
	  $(call sim_run_random,$(VPU_REGS_RTL_FILES) dv/unit/vpu_regs/lod_vpu_regs_tb.sv +seed=$* \
	    +cycles=$(UNIT_VPU_REGS_CYCLES),lod_vpu_regs_tb,$*,lod_vpu_regs), \
	  $(call sim_run,$(VPU_REGS_RTL_FILES) dv/unit/vpu_regs/lod_vpu_regs_tb.sv +seed=$* \
	    +cycles=$(UNIT_VPU_REGS_CYCLES),lod_vpu_regs_tb,$*)); \
	} > $(UNIT_RESULTS)/$@.log 2>&1; $(call unit_verdict,$@)
