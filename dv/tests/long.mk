# Longer mixed random runs, outside CI. The seeds are in dv/tests/long.txt.
LONG_TXNS ?= 800
LONG_ROUNDS ?= 10
LONG_SIM ?= verilator
LONG_JOBS ?= 2
LONG_RESULTS ?=

# Seed sweep at the long size, outside CI: SWEEP_VERILATOR_SEEDS and
# SWEEP_ALT_SEEDS seeds a build of SWEEP_BUILDS from SWEEP_FIRST_SEED on. The
# runs files are generated under SWEEP_DIR, and so are the images and the
# results.
SWEEP_FIRST_SEED ?= 1001
SWEEP_VERILATOR_SEEDS ?= 200
SWEEP_ALT_SEEDS ?= 50
SWEEP_BUILDS ?= large small
SWEEP_JOBS ?= 2
SWEEP_DIR ?= build/sweep
SWEEP_RESULTS ?= $(SWEEP_DIR)/results.txt

.PHONY: test-long test-sweep regress

# The images have no coverage and are kept apart from those of make test
test-long:
	python3 dv/run_tests.py --sim $(LONG_SIM) --only top --jobs $(LONG_JOBS) --top-compile-jobs $(LONG_JOBS) \
	  --no-coverage --build-dir build/long --runs dv/tests/long.txt --run-timeout 7200 \
	  $(if $(LONG_RESULTS),--results $(LONG_RESULTS)) \
	  --plusarg +mixed_txns=$(LONG_TXNS) --plusarg +mixed_rounds=$(LONG_ROUNDS)

# Both simulators run even when the first one fails, and any failed run fails
# the target. The Verilator images are built once, without coverage, with the
# design at -O1, because the runs are long.
test-sweep:
	@mkdir -p $(SWEEP_DIR)
	@rm -f $(SWEEP_RESULTS)
	@for count in $(SWEEP_VERILATOR_SEEDS) $(SWEEP_ALT_SEEDS); do \
	  test "$$count" -ge 0 2>/dev/null || { echo "seed count '$$count' is not a number"; exit 1; }; \
	done
	@for sim in verilator alt; do \
	  count=$(SWEEP_VERILATOR_SEEDS); \
	  if [ $$sim = alt ]; then count=$(SWEEP_ALT_SEEDS); fi; \
	  for build in $(SWEEP_BUILDS); do \
	    seed=$(SWEEP_FIRST_SEED); last=$$(($(SWEEP_FIRST_SEED) + count)); \
	    while [ $$seed -lt $$last ]; do echo "test_mixed_random $$build $$seed"; seed=$$((seed + 1)); done; \
	  done > $(SWEEP_DIR)/$$sim.txt; \
	done
	@status=0; \
	if [ -s $(SWEEP_DIR)/verilator.txt ]; then \
	  python3 dv/run_tests.py --sim verilator --only top --no-coverage --jobs $(SWEEP_JOBS) \
	    --top-compile-jobs $(SWEEP_JOBS) --build-dir $(SWEEP_DIR) --results $(SWEEP_RESULTS) \
	    --runs $(SWEEP_DIR)/verilator.txt --run-timeout 7200 \
	    --plusarg +mixed_txns=$(LONG_TXNS) --plusarg +mixed_rounds=$(LONG_ROUNDS) || status=1; \
	fi; \
	if [ -s $(SWEEP_DIR)/alt.txt ]; then \
	  python3 dv/run_tests.py --sim alt --only top --jobs $(SWEEP_JOBS) \
	    --build-dir $(SWEEP_DIR) --results $(SWEEP_RESULTS) \
	    --runs $(SWEEP_DIR)/alt.txt --run-timeout 7200 \
	    --plusarg +mixed_txns=$(LONG_TXNS) --plusarg +mixed_rounds=$(LONG_ROUNDS) || status=1; \
	fi; \
	if [ -s $(SWEEP_RESULTS) ]; then \
	  echo "sweep: $$(grep -c '^PASS ' $(SWEEP_RESULTS)) passed, $$(grep -vc '^PASS ' $(SWEEP_RESULTS)) failed, results in $(SWEEP_RESULTS)"; \
	else \
	  echo "sweep: no run was recorded"; status=1; \
	fi; \
	exit $$status

# REGRESSION
# The runs that CI leaves out, for each release commit: the second simulator
# on the large build's top-level tests, the long sizes and the seed sweep, on
# all cores. Every step runs even when an earlier one fails. A step that
# fails without a failed run in the results counts as one failed run.
REGRESS_DIR ?= build/regress
REGRESS_RESULTS := $(REGRESS_DIR)/results.txt

regress:
	@mkdir -p $(REGRESS_DIR)
	@rm -f $(REGRESS_RESULTS) $(REGRESS_DIR)/sweep.txt
	@status=0; \
	for step in test-alt-large test-long test-sweep; do \
	  before=$$(grep -c '^FAIL ' $(REGRESS_RESULTS) 2>/dev/null); \
	  echo "regress: $$step"; \
	  case $$step in \
	    test-sweep) \
	      $(MAKE) --no-print-directory test-sweep SWEEP_JOBS=$(JOBS) \
	        SWEEP_RESULTS=$(REGRESS_DIR)/sweep.txt; rc=$$?; \
	      cat $(REGRESS_DIR)/sweep.txt >> $(REGRESS_RESULTS) 2>/dev/null;; \
	    test-long) \
	      $(MAKE) --no-print-directory test-long LONG_JOBS=$(JOBS) \
	        LONG_RESULTS=$(REGRESS_RESULTS); rc=$$?;; \
	    *) \
	      $(MAKE) --no-print-directory $$step RESULTS=$(REGRESS_RESULTS); rc=$$?;; \
	  esac; \
	  after=$$(grep -c '^FAIL ' $(REGRESS_RESULTS) 2>/dev/null); \
	  if [ $$rc -ne 0 ]; then \
	    status=1; \
	    [ "$${after:-0}" -gt "$${before:-0}" ] || echo "FAIL regress/$$step (exit status $$rc)" >> $(REGRESS_RESULTS); \
	  fi; \
	done; \
	passed=$$(grep -c '^PASS ' $(REGRESS_RESULTS) 2>/dev/null); \
	failed=$$(grep -c '^FAIL ' $(REGRESS_RESULTS) 2>/dev/null); \
	known=$$(grep -c '^KNOWN-' $(REGRESS_RESULTS) 2>/dev/null); \
	echo "known issues run: $${known:-0} (not counted)"; \
	echo "$${passed:-0} passed, $${failed:-0} failed"; \
	[ $$status -eq 0 ] && [ "$${failed:-0}" -eq 0 ] && [ "$${passed:-0}" -gt 0 ]
