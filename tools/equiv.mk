# Equivalence of each unit's netlist with its RTL

EQUIV_BUILD ?= $(BUILD)/equiv
EQUIV_BUDGET ?= 1800
EQUIV_THREADS ?= 3
EQUIV_MODE ?= replace
EQUIV_SYNTH ?= 1
# The word UNIT stands for the unit's name. A routed netlist is checked with
# the stages of the synthesis run that it was laid out from.
EQUIV_NETLIST ?= $(SYN_BUILD)/UNIT/lod_UNIT.v
EQUIV_STAGES ?= $(SYN_BUILD)/UNIT/stages

equiv_netlist = $(subst UNIT,$(1),$(EQUIV_NETLIST))
equiv_stages = $(subst UNIT,$(1),$(EQUIV_STAGES))

.PHONY: equiv $(addprefix equiv-,$(SYN_UNITS))

# The unit is synthesized first, with stages, unless EQUIV_SYNTH is 0
$(addprefix equiv-,$(SYN_UNITS)): equiv-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -f $(EQUIV_BUILD)/$*/result.txt
	@if test "$(EQUIV_SYNTH)" != 0; then \
	  $(MAKE) --no-print-directory synth-$* SYN_STAGES=1 SYN_THREADS=$(EQUIV_THREADS) || exit 1; \
	fi
	EQUIV_MODE=$(EQUIV_MODE) bash $(ROOT)/tools/equiv_unit.sh $* $(call equiv_netlist,$*) \
	  $(call equiv_stages,$*) $(EQUIV_BUILD)/$* $(EQUIV_BUDGET) $(EQUIV_THREADS) \
	  $(call syn_unit_sources,$*)

# Every unit, also past one that fails, one at a time for memory, then a table
equiv:
	@status=0; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || status=1; \
	done; \
	mkdir -p $(EQUIV_BUILD); \
	echo "unit result wall memory verdict"; \
	for unit in $(SYN_UNITS); do \
	  cat $(EQUIV_BUILD)/$$unit/result.txt 2>/dev/null || echo "$$unit failed - - no result"; \
	done | tee $(EQUIV_BUILD)/summary.txt; \
	exit $$status
