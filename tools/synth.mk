# Synthesis and timing at the slow corner of ASAP7

SYNTHESIS_TOOL ?= gatesyn
SYN_THREADS ?= $(shell nproc)
SYN_BUILD ?= $(BUILD)/syn
# 1 also writes the inner stages that guide the equivalence checker
SYN_STAGES ?=

# Platform
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM
SYN_VT ?= RVT
SYN_CORNER ?= SS
SYN_STD_LIBS = \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYN_VT)_$(SYN_CORNER)_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(SYN_VT)_$(SYN_CORNER)_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz
SYN_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Design
SYN_DEFINES = LOD_RAM_MACROS
SYN_CORE_SOURCES = $(filter-out rtl/lod_ram_macro.sv,$(shell grep -v '^\s*\(\#\|//\|$$\)' $(CORE_FILES))) \
  rtl/lod_ram_macro.sv
SYN_UNITS = fetch bpu gdec ndec issue int fpu lsu mmu commit runahead biu

# The core keeps its units as modules, each built in place with the timing
# of the whole, because repeated modules of a large flat design were built
# apart from their surroundings and timed far off.
SYN_CORE_KEEP = $(addprefix lod_,$(SYN_UNITS))

# A unit alone: the shared package, the RAM wrapper and its own files, with
# its packages first
syn_unit_sources = rtl/lod_pkg.sv \
  $(wildcard rtl/lod_$(1)_pkg.sv) \
  $(wildcard rtl/lod_$(1)_*_pkg.sv) \
  rtl/lod_ram_sp.sv rtl/lod_ram_macro.sv \
  $(filter-out %_pkg.sv %_checker.sv,$(wildcard rtl/lod_$(1)_*.sv)) \
  rtl/lod_$(1).sv

# $(call syn_run,TOP,OUTDIR,SDC,SOURCES[,KEEP])
syn_run = mkdir -p $(2) && rm -rf $(2)/summary.txt $(2)/stages && $(SYNTHESIS_TOOL) $(ROOT)/tools/synth.tcl \
  top $(1) out $(2) sdc $(3) threads $(SYN_THREADS) keep "$(5)" $(if $(filter 1,$(SYN_STAGES)),stages $(2)/stages) \
  libs "$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)" dont_use "$(SYN_DONT_USE)" \
  defines "$(SYN_DEFINES)" files "$(4)" > $(2)/synth.log 2>&1 \
  || { echo "synthesis of $(1) failed, see $(2)/synth.log"; false; }

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS))

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_core,$(SYN_BUILD)/core,$(ROOT)/syn/lod_core.sdc,$(SYN_CORE_SOURCES),$(SYN_CORE_KEEP))
	@cat $(SYN_BUILD)/core/summary.txt

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_$*,$(SYN_BUILD)/$*,$(ROOT)/syn/lod_unit.sdc,$(call syn_unit_sources,$*))
	@cat $(SYN_BUILD)/$*/summary.txt

# Every unit, also past one that fails, then one line each
synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@status=0; \
	$(foreach unit,$(SYN_UNITS),echo "synthesis of lod_$(unit)"; \
	  $(call syn_run,lod_$(unit),$(SYN_BUILD)/$(unit),$(ROOT)/syn/lod_unit.sdc,$(call syn_unit_sources,$(unit))) || status=1; ) \
	for unit in $(SYN_UNITS); do \
	  if test -f $(SYN_BUILD)/$$unit/summary.txt; then \
	    grep -v '^path' $(SYN_BUILD)/$$unit/summary.txt | tr '\n' ' '; echo; \
	  else \
	    echo "lod_$$unit failed, see $(SYN_BUILD)/$$unit/synth.log"; \
	  fi; \
	done; \
	exit $$status

# Vector FP lanes, not yet in the core. The lanes are kept as modules for the
# same reason as the units of the core: built flat, the eight repeated FMA
# lanes were timed over 3 ns short of what they reach in place.
VPU_FP_SYN_SOURCES = $(filter-out rtl/lod_fpu.sv,$(filter rtl/lod_pkg.sv rtl/lod_fpu%,$(shell cat $(CORE_FILES)))) \
  $(shell cat rtl/lod_vpu_fp.f)

.PHONY: synth-vpu-fp
synth-vpu-fp:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_vpu_fp,$(SYN_BUILD)/vpu_fp,$(ROOT)/syn/lod_unit.sdc,$(VPU_FP_SYN_SOURCES),lod_fpu_pipe)
	@cat $(SYN_BUILD)/vpu_fp/summary.txt

# Vector integer lane as pipe V0 (multiplier and divider included), which the
# core does not instantiate yet
.PHONY: synth-vpu-int
synth-vpu-int:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_vpu_int_pipe,$(SYN_BUILD)/vpu_int,$(ROOT)/syn/lod_unit.sdc,rtl/lod_pkg.sv $(shell cat rtl/lod_vpu_int.f))
	@cat $(SYN_BUILD)/vpu_int/summary.txt

# Vector register file, write register, shadow copy and bypass, which the
# core does not instantiate yet
.PHONY: synth-vpu-regs
synth-vpu-regs:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_vpu_regs,$(SYN_BUILD)/vpu_regs,$(ROOT)/syn/lod_unit.sdc,rtl/lod_pkg.sv $(shell cat rtl/lod_vpu_regs.f))
	@cat $(SYN_BUILD)/vpu_regs/summary.txt

# The guest decoder's vector front alone, until lod_gdec instantiates it
.PHONY: synth-gdec-vector
synth-gdec-vector:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call syn_run,lod_gdec_vector,$(SYN_BUILD)/gdec_vector,$(ROOT)/syn/lod_unit.sdc,rtl/lod_pkg.sv $(shell cat rtl/lod_gdec_vector.f))
	@cat $(SYN_BUILD)/gdec_vector/summary.txt
