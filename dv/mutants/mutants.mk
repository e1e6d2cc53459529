# MUTATION TESTING
# The table is drawn once and committed before any run. A later draw only adds
# rows, so mutants-draw needs MUTANT_ADD=--add once the table exists.
MUTANT_SEED := calamine-rc-mutants-1
MUTANT_TABLE := dv/mutants/table.csv
MUTANT_DRAW_UNITS ?= cdiv p2pcam tx rx route order dwr drd outb err regs time
MUTANT_ADD ?=
MUTANT_COUNT ?= 30
MUTANT_JOBS ?= $(NPROC)
RESULTS ?= build/results.txt

# Units whose own unit tests pass; their rows run in CI
MUTANT_UNITS ?= cdiv p2pcam tx rx route order dwr drd outb err regs time ptm

.PHONY: mutants mutants-draw

mutants:
	python3 scripts/mutants.py --table $(MUTANT_TABLE) run --jobs $(MUTANT_JOBS) \
	  --results $(RESULTS) $(MUTANT_UNITS)

mutants-draw:
	python3 scripts/mutants.py --table $(MUTANT_TABLE) draw --seed $(MUTANT_SEED) \
	  --count $(MUTANT_COUNT) $(MUTANT_ADD) $(MUTANT_DRAW_UNITS)

# Equivalence proofs of survivors, outside CI because each takes minutes
MUTANT_IDS ?=
MUTANT_PROVE_ARGS ?=
.PHONY: mutants-prove
mutants-prove:
	python3 scripts/mutants.py --table $(MUTANT_TABLE) prove --jobs $(MUTANT_JOBS) $(MUTANT_PROVE_ARGS) \
	  --results $(RESULTS) $(MUTANT_IDS)
