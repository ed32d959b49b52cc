# Lodi-DBT build: lint, test, elab, model
SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
CORE_FILES := rtl/lod_core.f
CHECKER_FILES := rtl/lod_checkers.f
FORMAL_CHECKER_FILES := formal/lod_formal_checkers.f
JOBS ?= $(shell nproc)

include tools/tools.mk

.PHONY: lint-vpu-fp elab-vpu-fp lint-vpu-int elab-vpu-int lint-gdec-vector elab-gdec-vector
.PHONY: lint-vpu-regs elab-vpu-regs
.PHONY: all lint lint-verilator lint-verilator-core lint-verilator-checkers lint-slang lint-format format test elab model clean coverage

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-vpu-fp lint-vpu-int lint-gdec-vector lint-vpu-regs

# The design alone and with its checkers, as separate targets so that make -j
# runs them side by side
lint-verilator: lint-verilator-core lint-verilator-checkers

lint-verilator-core:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(CORE_FILES) --top-module lod_core

lint-verilator-checkers:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(CORE_FILES) -f $(CHECKER_FILES) -f $(FORMAL_CHECKER_FILES) --top-module lod_core

lint-slang:
	slang --quiet -f $(CORE_FILES) --top lod_core
	slang --quiet -f $(CORE_FILES) -f $(CHECKER_FILES) -f $(FORMAL_CHECKER_FILES) --top lod_core

# Vector FP lanes, not yet part of the core, with the scalar FPU files they reuse
VPU_FP_LIST := rtl/lod_vpu_fp.f
VPU_FP_CHECKER_LIST := rtl/lod_vpu_fp_checkers.f
VPU_FP_SHARED := $(filter-out rtl/lod_fpu.sv,$(filter rtl/lod_pkg.sv rtl/lod_fpu%,$(shell cat $(CORE_FILES))))

lint-vpu-fp:
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(VPU_FP_SHARED) -f $(VPU_FP_LIST) --top-module lod_vpu_fp
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(VPU_FP_SHARED) -f $(VPU_FP_LIST) -f $(VPU_FP_CHECKER_LIST) \
	  --top-module lod_vpu_fp
	slang --quiet $(VPU_FP_SHARED) -f $(VPU_FP_LIST) --top lod_vpu_fp
	slang --quiet $(VPU_FP_SHARED) -f $(VPU_FP_LIST) -f $(VPU_FP_CHECKER_LIST) --top lod_vpu_fp

# Vector integer lanes, not yet part of the core: each pipe configuration on its own
VPU_INT_LIST := rtl/lod_vpu_int.f
VPU_INT_CHECKER_LIST := rtl/lod_vpu_int_checkers.f

lint-vpu-int:
	verilator --lint-only -Wall rtl/lint_waivers.vlt rtl/lod_pkg.sv -f $(VPU_INT_LIST) -f $(VPU_INT_CHECKER_LIST) \
	  --top-module lod_vpu_int_pipe -GHAS_MULTIPLY=1
	verilator --lint-only -Wall rtl/lint_waivers.vlt rtl/lod_pkg.sv -f $(VPU_INT_LIST) -f $(VPU_INT_CHECKER_LIST) \
	  --top-module lod_vpu_int_pipe -GHAS_MULTIPLY=0
	slang --quiet rtl/lod_pkg.sv -f $(VPU_INT_LIST) -f $(VPU_INT_CHECKER_LIST) --top lod_vpu_int_pipe -G HAS_MULTIPLY=1
	slang --quiet rtl/lod_pkg.sv -f $(VPU_INT_LIST) -f $(VPU_INT_CHECKER_LIST) --top lod_vpu_int_pipe -G HAS_MULTIPLY=0

# The guest decoder's vector front on its own, until lod_gdec instantiates it
GDEC_VECTOR_FILES := rtl/lod_pkg.sv -f rtl/lod_gdec_vector.f

lint-gdec-vector:
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(GDEC_VECTOR_FILES) --top-module lod_gdec_vector
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(GDEC_VECTOR_FILES) rtl/lod_gdec_vector_checker.sv \
	  --top-module lod_gdec_vector
	slang --quiet $(GDEC_VECTOR_FILES) --top lod_gdec_vector
	slang --quiet $(GDEC_VECTOR_FILES) rtl/lod_gdec_vector_checker.sv --top lod_gdec_vector

# Vector register file, write register, shadow copy and bypass, until lod_vpu
# instantiates them
VPU_REGS_FILES := rtl/lod_pkg.sv -f rtl/lod_vpu_regs.f

lint-vpu-regs:
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(VPU_REGS_FILES) --top-module lod_vpu_regs
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(VPU_REGS_FILES) rtl/lod_vpu_regs_checker.sv \
	  --top-module lod_vpu_regs
	slang --quiet $(VPU_REGS_FILES) --top lod_vpu_regs
	slang --quiet $(VPU_REGS_FILES) rtl/lod_vpu_regs_checker.sv --top lod_vpu_regs

# Verible layout of every RTL file, with the options in rtl/verible.flags
RTL_SOURCES := $(wildcard rtl/*.sv)

lint-format:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$file > /dev/null 2>&1 \
	    || { echo "lint-format: $$file is not in Verible layout"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $(RTL_SOURCES)

elab: elab-vpu-fp elab-vpu-int elab-gdec-vector elab-vpu-regs
	$(call elab_check,lod_core,$(CORE_FILES))

elab-vpu-fp:
	@mkdir -p $(BUILD)
	@printf '%s\n' $(VPU_FP_SHARED) $$(cat $(VPU_FP_LIST)) > $(BUILD)/lod_vpu_fp_all.f
	$(call elab_check,lod_vpu_fp,$(BUILD)/lod_vpu_fp_all.f)

elab-vpu-int:
	@mkdir -p $(BUILD)
	@printf '%s\n' rtl/lod_pkg.sv $$(cat $(VPU_INT_LIST)) > $(BUILD)/lod_vpu_int_all.f
	$(call elab_check,lod_vpu_int_pipe,$(BUILD)/lod_vpu_int_all.f)

elab-gdec-vector:
	@mkdir -p $(BUILD)
	@printf '%s\n' rtl/lod_pkg.sv $$(cat rtl/lod_gdec_vector.f) > $(BUILD)/lod_gdec_vector_all.f
	$(call elab_check,lod_gdec_vector,$(BUILD)/lod_gdec_vector_all.f)

elab-vpu-regs:
	@mkdir -p $(BUILD)
	@printf '%s\n' rtl/lod_pkg.sv $$(cat rtl/lod_vpu_regs.f) > $(BUILD)/lod_vpu_regs_all.f
	$(call elab_check,lod_vpu_regs,$(BUILD)/lod_vpu_regs_all.f)

include dv/tests.mk
include dv/unit/unit.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include dv/gate/gate.mk

test: test-top

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
