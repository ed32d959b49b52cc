# Netlist runs of the full core, outside CI

GATE_BUILD ?= $(BUILD)/gate
GATE_RUN := $(GATE_BUILD)/run
GATE_NETLIST ?= $(SYN_BUILD)/core/lod_core.v
GATE_CORE_LIST := $(GATE_BUILD)/core.f
GATE_TESTS := hello native_basic

# Checkers that bind to a kept unit and read only its ports
GATE_CHECKER_LIST ?= dv/gate/checkers.f

# Platform cell models without timing, our macro models and the shared package
GATE_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATE_CORE_FILES = rtl/lod_pkg.sv $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v \
  syn/models/lod_sram_model.sv $(addprefix syn/models/,$(addsuffix .sv,$(SYN_MACROS))) $(GATE_NETLIST)

.PHONY: gate $(addprefix gate-,$(GATE_TESTS)) gate-native

$(GATE_CORE_LIST): FORCE
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_RUN)
	@printf '%s\n' $(GATE_CORE_FILES) > $@

# Each test goes through its RTL rule and check with the netlist in place of the
# RTL. The other bound checkers read RTL internals and are left out. A netlist
# run is compiled once, so it keeps no compile cache.
$(addprefix gate-,$(GATE_TESTS)): gate-%: $(GATE_CORE_LIST)
	@rm -f $(GATE_RUN)/$*.result
	@/usr/bin/time -v -o $(GATE_RUN)/$*.time $(MAKE) --no-print-directory TOP_RUN=$(GATE_RUN) \
	  TOP_CORE_LIST=$(GATE_CORE_LIST) TOP_CHECKER_LIST=$(GATE_CHECKER_LIST) TOP_TB_LIST=dv/gate/gate.f \
	  SIM_OPTIONS="$(GATE_SIM_OPTIONS)" SIM_CACHE_SLOTS=0 $(GATE_RUN)/$*.result; status=$$?; \
	grep -h -E 'Elapsed|Maximum resident' $(GATE_RUN)/$*.time; exit $$status

gate-native: gate-native_basic

gate:
	@status=0; for test in $(GATE_TESTS); do $(MAKE) --no-print-directory gate-$$test || status=1; done; \
	cat $(addprefix $(GATE_RUN)/,$(addsuffix .result,$(GATE_TESTS))) 2>/dev/null | grep -E '^TEST (PASSED|FAILED)'; \
	exit $$status

.PHONY: FORCE
FORCE:
