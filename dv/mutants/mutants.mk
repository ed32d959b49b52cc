# Mutation testing: deliberate faults planted on copies of the RTL

MUTANT_TABLE ?= dv/mutants/table.csv
MUTANT_WORK ?= $(BUILD)/mutants
MUTANT_SEED ?= lodi-dbt-mutants-1
MUTANT_JOBS ?= $(JOBS)
# Units whose share of the table runs in CI; empty runs every row
MUTANT_UNITS ?=
# Make target that must kill each unit's mutants, where it is not the top-level suite
MUTANT_TESTS ?= fpu=test-unit-fpu ndec=test-unit-ndec
MUTANT_FLAGS ?=

.PHONY: mutants mutants-draw

# Draws once and then only adds rows, so it never runs in CI
mutants-draw:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED) --work $(MUTANT_WORK) \
	  $(addprefix --test ,$(MUTANT_TESTS))

mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) -j $(MUTANT_JOBS) \
	  $(if $(strip $(MUTANT_UNITS)),--units "$(MUTANT_UNITS)") $(MUTANT_FLAGS)
