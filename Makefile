# Lodi-DBT build: lint, test, elab, model
SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
CORE_FILES := rtl/lod_core.f
CHECKER_FILES := rtl/lod_checkers.f
FORMAL_CHECKER_FILES := formal/lod_formal_checkers.f
JOBS ?= $(shell nproc)

include tools/tools.mk

.PHONY: lint-gdec-vector
.PHONY: all lint lint-verilator lint-verilator-core lint-verilator-checkers lint-slang lint-format format test elab model clean coverage

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-gdec-vector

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

# The guest decoder's vector front on its own, until lod_gdec instantiates it
GDEC_VECTOR_FILES := rtl/lod_pkg.sv rtl/lod_gdec_vector_pkg.sv rtl/lod_gdec_vector_decode.sv rtl/lod_gdec_vector.sv

lint-gdec-vector:
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(GDEC_VECTOR_FILES) --top-module lod_gdec_vector
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(GDEC_VECTOR_FILES) rtl/lod_gdec_vector_checker.sv \
	  --top-module lod_gdec_vector
	slang --quiet $(GDEC_VECTOR_FILES) --top lod_gdec_vector
	slang --quiet $(GDEC_VECTOR_FILES) rtl/lod_gdec_vector_checker.sv --top lod_gdec_vector

# Verible layout of every RTL file, with the options in rtl/verible.flags
RTL_SOURCES := $(wildcard rtl/*.sv)

lint-format:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$file > /dev/null 2>&1 \
	    || { echo "lint-format: $$file is not in Verible layout"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $(RTL_SOURCES)

elab:
	$(call elab_check,lod_core,$(CORE_FILES))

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
