# Layout of each unit with the router under the OpenROAD flow scripts

ROUTER ?= /usr/local/bin/laypnr
PNR_BUILD ?= $(BUILD)/pnr
PNR_CORES ?= 3
PNR_CONFIG = $(ROOT)/syn/pnr/config.mk
PNR_SYNTH ?= 1

# $(call pnr_results,UNIT)
pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base

.PHONY: pnr pnr-report $(addprefix pnr-,$(SYN_UNITS))

# Large units last, so that they do not overlap each other
pnr: $(addprefix pnr-,$(filter-out issue lsu,$(SYN_UNITS)))
	$(MAKE) pnr-issue
	$(MAKE) pnr-lsu
	$(MAKE) pnr-report

# The flow starts from the synthesized netlist and the unit constraints,
# given as its own synthesis results so that it runs no synthesis of its own.
$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@if test "$(PNR_SYNTH)" = 1; then $(MAKE) synth-$* SYN_THREADS=$(PNR_CORES); fi
	@test -f $(SYN_BUILD)/$*/lod_$*.v || { echo "no netlist for lod_$*"; exit 1; }
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(call pnr_results,$*)
	cp $(SYN_BUILD)/$*/lod_$*.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(ROOT)/syn/lod_unit.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	cd $(PNR_BUILD)/$* && MAKEFLAGS= /usr/bin/time -v -o time.log \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$* \
	  OPENROAD_EXE=$(ROUTER) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  > layout.log 2>&1 || { echo "layout of lod_$* failed, see $(PNR_BUILD)/$*/layout.log"; false; }
	@grep -E 'Elapsed|Maximum resident' $(PNR_BUILD)/$*/time.log

pnr-report:
	python3 $(ROOT)/tools/pnr_report.py $(PNR_BUILD) $(SYN_UNITS)
