# Tool commands, kept in one place so the rest of the build names no tool.

# Simulator: compile and run one testbench.
# $(call sim_run,ARGS,TOP,SEED) with ARGS the file lists (-f LIST), files and plusargs
# SIM_OPTIONS adds options to every run (the netlist runs set it).
SIMULATOR ?= poppy
SIM_OPTIONS ?=

# One simulator thread a run, because parallel make runs fill the cores and
# more threads cost CPU time (tools/README.rst). With one thread the run also
# keeps to one compiled form whatever the load of the host (--repeat), so that
# the compile caches serve every run. Empty leaves the simulator's own
# default, and a thread count in SIM_OPTIONS wins.
SIM_THREADS ?= 1
sim_threads = $(if $(and $(SIM_THREADS),$(if $(findstring --threads,$(SIM_OPTIONS)),,1)),--threads $(SIM_THREADS) \
  $(if $(filter 1,$(SIM_THREADS)),--repeat))

# Compile caches (sim_cache.sh): a folder per run in flight, or for the core
# runs of the tests one warm folder that all of them read; SLOTS 0 turns them off
SIM_CACHE ?= $(or $(BUILD),build)/sim-cache
SIM_CACHE_SLOTS ?= $(shell nproc)
sim_cached = bash tools/sim_cache.sh $(SIM_CACHE) $(SIM_CACHE_SLOTS)

sim_run = $(sim_cached) $(SIMULATOR) sim $(sim_threads) $(SIM_OPTIONS) $(1) --top $(2) --seed $(3)

# The warm folder: sim_warm fills it one run at a time, for a rule that then
# writes $(SIM_CACHE_WARM), and sim_run_shared reads it once that file is there.
# SIM_CACHE_WARM is empty without caches.
SIM_CACHE_WARM = $(if $(filter-out 0,$(SIM_CACHE_SLOTS)),$(SIM_CACHE)/warm.done)
sim_warm = bash tools/sim_cache.sh --warm $(SIM_CACHE) $(SIMULATOR) sim $(sim_threads) $(SIM_OPTIONS) $(1) \
  --top $(2) --seed $(3)
sim_run_shared = bash tools/sim_cache.sh --shared $(SIM_CACHE) $(SIM_CACHE_SLOTS) $(SIMULATOR) sim $(sim_threads) \
  $(SIM_OPTIONS) $(1) --top $(2) --seed $(3)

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
