# Mutation testing: deliberate faults planted on copies of the RTL

MUTANT_TABLE ?= dv/mutants/table.csv
MUTANT_WORK ?= $(BUILD)/mutants
MUTANT_SEED ?= lodi-dbt-mutants-1
MUTANT_JOBS ?= $(JOBS)
# Units whose share of the table runs in CI; empty runs every row
MUTANT_UNITS ?=
# Make target that must kill each unit's mutants, where it is not the top-level suite
MUTANT_TESTS ?= fpu=test-unit-fpu ndec=test-unit-ndec
# A mutant that prints an error on every cycle runs far slower than its
# baseline, and on a loaded host 120 s was seen to end such a run (M29) before
# the test's own verdict. A top-level test that make test has passed on the
# same sources is not run again as a baseline.
MUTANT_FLAGS ?= --timeout-floor 600 --reuse-results

.PHONY: mutants mutants-draw mutants-draw-prefetch

# Draws once and then only adds rows, so it never runs in CI
mutants-draw:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED) --work $(MUTANT_WORK) \
	  $(addprefix --test ,$(MUTANT_TESTS)) $(MUTANT_DRAW_FLAGS)

# The prefetcher's draw: six more rows, half of them control, from the lines
# that the prefetcher added to the RTL since release 1.0
MUTANT_PREFETCH_BASE ?= 38c2107
mutants-draw-prefetch:
	$(MAKE) mutants-draw MUTANT_DRAW_FLAGS="--since $(MUTANT_PREFETCH_BASE) --control 18 --data 18 --per-unit 40"


# Each tree compiles its one test once, so its runs keep no compile cache,
# and a mutant is timed against a baseline compiled the same way
MUTANT_COMMAND ?= make -s -C {tree} {test} SIM_CACHE_SLOTS=0

mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) -j $(MUTANT_JOBS) \
	  --command "$(MUTANT_COMMAND)" $(if $(strip $(MUTANT_UNITS)),--units "$(MUTANT_UNITS)") $(MUTANT_FLAGS)

# Equivalence proofs of the rows marked equivalent. CI runs them beside the
# coverage run, and a row marked equivalent passes only when its proof closes
# in that run.
MUTANT_PROOFS ?= M15 M16 M17 M38
MUTANT_PROOF_BUDGET ?= 1800
MUTANT_PROOF_M15 := --method checker --mode reset --top lod_gdec --files rtl/lod_pkg.sv \
  rtl/lod_gdec_align.sv rtl/lod_gdec_decode.sv rtl/lod_gdec_expand.sv rtl/lod_gdec.sv
MUTANT_PROOF_M16 := --method induction --engine kind --files rtl/lod_pkg.sv rtl/lod_bpu_pkg.sv
MUTANT_PROOF_M17 := --method induction --files rtl/lod_pkg.sv --differ "owner_q:u_gold.state_q != 3'd0"
MUTANT_PROOF_M38 := --method checker --mode reset --top lod_gdec_queue_loop --files rtl/lod_pkg.sv \
  rtl/lod_fetch_queue.sv rtl/lod_gdec_expand.sv rtl/lod_gdec_align.sv dv/mutants/lod_gdec_queue_loop.sv

.PHONY: mutants-prove $(addprefix mutants-prove-,$(MUTANT_PROOFS))
mutants-prove: $(addprefix mutants-prove-,$(MUTANT_PROOFS))

$(addprefix mutants-prove-,$(MUTANT_PROOFS)): mutants-prove-%:
	python3 dv/mutants/prove.py $* --table $(MUTANT_TABLE) --work $(MUTANT_WORK)/prove \
	  --timeout $(MUTANT_PROOF_BUDGET) $(MUTANT_PROOF_$*)
