# Line and branch coverage of the RTL in Verilator, included after dv/tests.mk and dv/unit/unit.mk

COVERAGE_BUILD ?= build/cov
COVERAGE_SCRIPTS := dv/coverage
COVERAGE_MINIMUM ?= 90
COVERAGE_BUILD_JOBS ?= 8
# Lines added since release 1.0 (the prefetcher) are reported on their own,
# and the prefetch checker's cover points must be hit like the bench's
COVERAGE_SINCE ?= 38c2107
COVERAGE_CHECKER_COVERS ?= $(wildcard rtl/lod_lsu_prefetch_checker.sv)
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

# The coverage set-up code is one very large function that takes minutes to
# optimize, so set-up code is compiled at -O0 and evaluation code at -O1. The
# generated files are compiled one by one rather than joined into one file per
# build job, because the joined files each took longer than all the rest.
COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
  --coverage-per-instance --x-initial unique -Wno-fatal --build-jobs $(COVERAGE_BUILD_JOBS) \
  --output-groups 0 -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1"

COVERAGE_TOP_BIN := $(COVERAGE_BUILD)/top/obj/Vlod_tb_top
COVERAGE_FPU_BIN := $(COVERAGE_BUILD)/fpu/obj/Vlod_fpu_tb
COVERAGE_NDEC_BIN := $(COVERAGE_BUILD)/ndec/obj/Vlod_ndec_tb
COVERAGE_MMU_BIN := $(COVERAGE_BUILD)/mmu/obj/Vlod_mmu_tb

COVERAGE_TOP_RUNS := $(addprefix $(COVERAGE_BUILD)/top/,$(addsuffix .dat,$(TOP_LONG_TESTS) \
  $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS) $(NATIVE_TESTS))))
COVERAGE_FPU_RUNS := $(addprefix $(COVERAGE_BUILD)/fpu/seed,$(addsuffix .dat,$(UNIT_FPU_SEEDS)))
COVERAGE_NDEC_RUNS := $(addprefix $(COVERAGE_BUILD)/ndec/seed,$(addsuffix .dat,$(UNIT_NDEC_SEEDS)))
COVERAGE_MMU_RUNS := $(COVERAGE_BUILD)/mmu/seed1.dat
COVERAGE_RUNS := $(COVERAGE_TOP_RUNS) $(COVERAGE_FPU_RUNS) $(COVERAGE_NDEC_RUNS) $(COVERAGE_MMU_RUNS)

.PHONY: coverage coverage-build coverage-programs

coverage: $(COVERAGE_BUILD)/report.txt
	@cat $<; ! grep -q '^coverage: FAILED' $<

coverage-build: $(COVERAGE_TOP_BIN) $(COVERAGE_FPU_BIN) $(COVERAGE_NDEC_BIN) $(COVERAGE_MMU_BIN)

# Models; a failed build leaves its log and stops the run
# $(call coverage_model,FILES,TOP,OUTPUT)
coverage_model = mkdir -p $(dir $(3)) && \
  $(VERILATOR) $(COVERAGE_FLAGS) $(1) --top-module $(2) -Mdir $(dir $(3)) \
    > $(dir $(3))../build.log 2>&1 || { tail -20 $(dir $(3))../build.log; exit 1; }

$(COVERAGE_TOP_BIN): $(TOP_SOURCES)
	@$(call coverage_model,-f $(TOP_CORE_LIST) $(addprefix -f ,$(TOP_CHECKER_LIST)) -f dv/tb/tb.f,lod_tb_top,$@)

$(COVERAGE_FPU_BIN): $(FPU_RTL_FILES) dv/unit/fpu/lod_fpu_tb.sv
	@$(call coverage_model,$^,lod_fpu_tb,$@)

$(COVERAGE_NDEC_BIN): $(NDEC_RTL_FILES) dv/model/lod_native_pkg.sv dv/unit/ndec/lod_ndec_tb.sv
	@$(call coverage_model,$^,lod_ndec_tb,$@)

$(COVERAGE_MMU_BIN): $(MMU_RTL_FILES) dv/unit/mmu/lod_mmu_tb.sv
	@$(call coverage_model,$^,lod_mmu_tb,$@)

# Each run keeps its log, its coverage file and a verdict line. A run that
# fails still counts towards coverage, and the report names it.
# $(call coverage_run,BINARY,PLUSARGS,SEED,DATFILE)
coverage_name = $(notdir $(patsubst %/,%,$(dir $(4))))/$(notdir $(basename $(4)))
coverage_run = $(1) $(2) +verilator+seed+$(3) +verilator+coverage+file+$(4) > $(4:.dat=.log) 2>&1; \
  status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(4:.dat=.log) && [ -f $(4) ]; \
  then echo "PASSED $(coverage_name)"; \
  else echo "FAILED $(coverage_name) (status $$status, see $(4:.dat=.log))"; fi > $(4:.dat=.verdict); \
  touch $(4)

# Files that a test's plusargs write (the W trace of the distance checks) go
# to the coverage folder, because the coverage runs go beside the tests
coverage_outputs = $(subst $(TOP_RUN)/,$(COVERAGE_BUILD)/top/,$(1))

# Top-level tests with their own plusargs and seeds. A random start fills
# every variable without a reset from the seed, bench included.
coverage_top_args = +image=$(TOP_PROG)/$(call top_program,$(1)).hex \
  +commit_log=$(COVERAGE_BUILD)/top/$(1).commit $(call coverage_outputs,$(TOP_ARGS_$(1))) \
  $$(cat $(TOP_PROG)/$(call top_program,$(1)).window) \
  $(if $(filter random,$(TOP_START_$(1))),+verilator+rand+reset+2)

define coverage_top_rule
$(COVERAGE_BUILD)/top/$(1).dat: $(COVERAGE_TOP_BIN) $(TOP_PROG)/$(call top_program,$(1)).hex
	@$$(call coverage_run,$(COVERAGE_TOP_BIN),$$(call coverage_top_args,$(1)),$(call top_seed,$(1)),$$@)
endef
$(foreach test,$(TOP_TESTS),$(eval $(call coverage_top_rule,$(test))))

# Native tests: guest image, translation and plusargs as in their own runs
coverage_native_args = +image=$(NATIVE_PROG)/$(call native_program,$(1)).hex \
  +native_image=$(NATIVE_PROG)/$(1).tc.hex +commit_log=$(COVERAGE_BUILD)/top/$(1).commit \
  $(call coverage_outputs,$(NATIVE_ARGS_$(1))) $$$$(cat $(NATIVE_PROG)/$(1).tc.window)

define coverage_native_rule
$(COVERAGE_BUILD)/top/$(1).dat: $(COVERAGE_TOP_BIN) $(NATIVE_PROG)/$(call native_program,$(1)).hex \
  $(NATIVE_PROG)/$(1).tc.hex $(NATIVE_PROG)/$(call native_program,$(1)).syms
	@$$(call coverage_run,$(COVERAGE_TOP_BIN),$(call coverage_native_args,$(1)),$(or $(NATIVE_SEED_$(1)),1),$$@)
endef
$(foreach test,$(NATIVE_TESTS),$(eval $(call coverage_native_rule,$(test))))

# Every program that the coverage runs load, so that CI can build them once
# before the tests and these runs start side by side
coverage-programs: $(foreach test,$(TOP_TESTS),$(TOP_PROG)/$(call top_program,$(test)).hex) \
  $(foreach test,$(NATIVE_TESTS),$(NATIVE_PROG)/$(call native_program,$(test)).hex \
  $(NATIVE_PROG)/$(test).tc.hex $(NATIVE_PROG)/$(call native_program,$(test)).syms)

# Unit benches on the seeds of their own runs
$(COVERAGE_BUILD)/fpu/seed%.vec: dv/unit/fpu/fpu_vectors.py
	@mkdir -p $(@D)
	@python3 $< --seed $* --random $(UNIT_FPU_RANDOM) $(if $(filter 1,$*),--directed) --output $@

$(COVERAGE_BUILD)/fpu/seed%.dat: $(COVERAGE_FPU_BIN) $(COVERAGE_BUILD)/fpu/seed%.vec
	@$(call coverage_run,$(COVERAGE_FPU_BIN),+vectors=$(COVERAGE_BUILD)/fpu/seed$*.vec,$*,$@)

$(COVERAGE_BUILD)/ndec/seed%.dat: $(COVERAGE_NDEC_BIN)
	@$(call coverage_run,$(COVERAGE_NDEC_BIN),+streams=$(UNIT_NDEC_STREAMS) +seed=$*,$*,$@)

$(COVERAGE_BUILD)/mmu/seed%.dat: $(COVERAGE_MMU_BIN)
	@$(call coverage_run,$(COVERAGE_MMU_BIN),,$*,$@)

.PRECIOUS: $(COVERAGE_BUILD)/fpu/seed%.vec

# Merge, annotate and report
$(COVERAGE_BUILD)/merged.dat: $(COVERAGE_RUNS)
	@$(VERILATOR_COVERAGE) --write $@ $(foreach run,$^,$(if $(shell test -s $(run) && echo 1),$(run)))
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/merged.info $@
	@rm -rf $(COVERAGE_BUILD)/annotate
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/annotate --annotate-min 1 $@ > /dev/null

$(COVERAGE_BUILD)/report.txt: $(COVERAGE_BUILD)/merged.dat $(COVERAGE_SCRIPTS)/coverage_report.py \
  $(COVERAGE_SCRIPTS)/exclusions.txt dv/known_failures.txt
	@python3 $(COVERAGE_SCRIPTS)/coverage_report.py $< \
	  --exclusions $(COVERAGE_SCRIPTS)/exclusions.txt --minimum $(COVERAGE_MINIMUM) \
	  --known-failures dv/known_failures.txt \
	  $(if $(COVERAGE_SINCE),--since $(COVERAGE_SINCE)) \
	  $(if $(COVERAGE_CHECKER_COVERS),--checker-covers $(COVERAGE_CHECKER_COVERS)) \
	  --verdicts $(COVERAGE_RUNS:.dat=.verdict) > $@
