# Tool commands, kept in one place so the rest of the build names no tool.

# Simulator: compile and run one testbench.
# $(call sim_run,ARGS,TOP,SEED) with ARGS the file lists (-f LIST), files and plusargs
# SIM_OPTIONS adds options to every run (the netlist runs set it).
SIMULATOR ?= poppy
SIM_OPTIONS ?=

# One simulator thread a run, because parallel make runs fill the cores and
# more threads cost CPU time (tools/README.rst). Empty leaves the simulator's
# own default, and a thread count in SIM_OPTIONS wins.
SIM_THREADS ?= 1
sim_threads = $(if $(and $(SIM_THREADS),$(if $(findstring --threads,$(SIM_OPTIONS)),,1)),--threads $(SIM_THREADS))

# Compile caches, one per run in flight (sim_cache.sh); 0 turns them off
SIM_CACHE ?= $(or $(BUILD),build)/sim-cache
SIM_CACHE_SLOTS ?= $(shell nproc)
sim_cached = bash tools/sim_cache.sh $(SIM_CACHE) $(SIM_CACHE_SLOTS)

sim_run = $(sim_cached) $(SIMULATOR) sim $(sim_threads) $(SIM_OPTIONS) $(1) --top $(2) --seed $(3)

# Simulator from a random two-state start: $(call sim_run_random,ARGS,TOP,SEED,MODULE)
sim_run_random = $(sim_cached) $(SIMULATOR) sim $(sim_threads) $(SIM_OPTIONS) $(1) --top $(2) --seed $(3) \
  --two-state=random:$(3) --two-state-module $(4)

# Synthesis front end as a design check: no latch, loop, undriven or multiply
# driven net. $(call elab_check,TOP,FILELIST)
SYNTHESIS_TOOL ?= gatesyn
elab_check = $(SYNTHESIS_TOOL) lint --top $(1) --rules chip --no-latches -f $(2)
include tools/synth.mk
include tools/gate.mk
include tools/equiv.mk
include tools/pnr.mk
