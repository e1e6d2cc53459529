# Calamine-RC build, lint and test targets.

BUILDS := large small
MACRO_MODELS := $(wildcard rtl/macros/*.sv)
RTL_SOURCES := $(shell find rtl -name '*.sv' -not -path 'rtl/macros/*')
RESULTS ?= build/results.txt
CHECK := RESULTS=$(RESULTS) scripts/check.sh

# Cores of the machine, or of the taskset that make runs under
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
CORE_POOL := $(CURDIR)/build/cores

include tools/tools.mk
include syn/asap7.mk
-include formal/eqy.mk
-include formal/formal.mk
-include model/model.mk
-include dv/mutants/mutants.mk
-include dv/tests/long.mk
-include syn/pnr.mk

.PHONY: all ci checks lint test test-alt test-alt-large coverage elab format clean results-reset synth

all: lint test elab

# Everything CI runs, in one results file. The checks, the simulations, the
# mutants and the coverage point lists run side by side and draw on one pool
# of NPROC cores, and coverage merges what the Verilator tests wrote. The
# checks hold one core of the pool and run one after the other, so that the
# proofs are not slowed past their time limits. make regress (dv/tests/long.mk)
# holds the runs that CI leaves out.
ci: results-reset
	-rm -rf $(CORE_POOL)
	-CAL_CORE_POOL=$(CORE_POOL) CAL_CORES=$(NPROC) \
	  $(MAKE) --no-print-directory -k -j 5 --output-sync=target checks test test-alt mutants \
	  $(COVERAGE_POINTS)
	-$(MAKE) --no-print-directory coverage

checks:
	python3 scripts/core_pool.py 1 $(MAKE) --no-print-directory -j 1 -k lint elab eqy formal

results-reset:
	@mkdir -p build
	@rm -f $(RESULTS)

# LINT
# SYNCASYNCNET is waived because every assertion disables on the asynchronous
# reset, which Verilator reports although it adds no logic.
VERILATOR_LINT_WAIVERS := -Wno-SYNCASYNCNET

lint:
	@status=0; \
	for build in $(BUILDS); do \
	  $(CHECK) lint/verilator/$$build -- verilator --lint-only -Wall $(VERILATOR_LINT_WAIVERS) \
	    -f rtl/cal_$$build.f -f rtl/macros.f --top-module cal_top || status=1; \
	  $(CHECK) lint/slang/$$build -- slang -f rtl/cal_$$build.f -f rtl/macros.f \
	    --top cal_top || status=1; \
	done; \
	$(CHECK) lint/format -- verible-verilog-format --verify --inplace $(RTL_SOURCES) || status=1; \
	$(CHECK) lint/golden-tlp -- sh -c 'python3 dv/scripts/gen_golden_tlp.py -o build/golden_tlp.hex && \
	  cmp build/golden_tlp.hex dv/tests/cases/golden_tlp.hex' || status=1; \
	exit $$status

format:
	verible-verilog-format --inplace $(RTL_SOURCES)

# TESTS
# The Verilator images are built with coverage, and every run leaves its data
# next to its image for make coverage.
test:
	python3 dv/run_tests.py --sim verilator --jobs $(JOBS) --results $(RESULTS)

# The second simulator runs the same unit tests and the small build's
# top-level tests. Its large-build runs are in make regress.
test-alt:
	python3 dv/run_tests.py --sim alt --jobs $(JOBS) --results $(RESULTS) --build-dir build/test \
	  --tests '^(unit|top/small)/'

test-alt-large:
	python3 dv/run_tests.py --sim alt --only top --jobs $(JOBS) --results $(RESULTS) \
	  --build-dir build/test --tests '^top/large/'

# COVERAGE
# Line and branch coverage of rtl/ and the cover points, merged over every
# Verilator run of make test. Missing data fails, and so does a figure under
# COVERAGE_LIMIT or a cover point never hit. dv/coverage/exclusions.txt holds
# every exclusion with its reason. COVERAGE_TESTS limits the check to the runs
# whose label matches, as for a partial make test.
COVERAGE_LIMIT ?= 90
COVERAGE_TESTS ?=

# The large build's image holds only the cover points, so the check compares
# the data with the points of both top images written with full coverage,
# which are verilated for it and not compiled. A list that could not be
# written fails the check.
COVERAGE_POINTS := build/coverage/points/verilator/done
COVERAGE_INPUTS := $(shell find rtl dv/tb dv/coverage -type f 2>/dev/null)

$(COVERAGE_POINTS): $(COVERAGE_INPUTS) dv/run_tests.py
	@rm -rf $(dir $@)
	-python3 dv/run_tests.py --sim verilator --only top --verilate-only --jobs 1 \
	  --build-dir build/coverage/points && touch $@

coverage: $(COVERAGE_POINTS)
	python3 scripts/coverage.py --limit $(COVERAGE_LIMIT) --results $(RESULTS) \
	  --points $(dir $(COVERAGE_POINTS)) $(if $(COVERAGE_TESTS),--tests '$(COVERAGE_TESTS)')

# ELABORATION
elab:
	@status=0; \
	for build in $(BUILDS); do \
	  $(CHECK) elab/$$build -- $(ELAB) -f rtl/cal_$$build.f || status=1; \
	done; \
	exit $$status

# SYNTHESIS
# Both builds at the slow corner, one after the other; not part of ci.
SYNTH_THREADS ?= 2

synth:
	@status=0; \
	for build in $(BUILDS); do \
	  rm -rf $(SYN_DIR)/$$build; mkdir -p $(SYN_DIR)/$$build; \
	  echo "synthesis of the $$build build, log in $(SYN_DIR)/$$build.log"; \
	  $(SYNTH) rtl/cal_$$build.f $(SYN_DIR)/$$build $(SYNTH_THREADS) > $(SYN_DIR)/$$build.log 2>&1 || status=1; \
	done; \
	$(SYNTH_REPORT) --dir $(SYN_DIR) $(BUILDS) > $(SYN_DIR)/summary.txt || status=1; \
	cat $(SYN_DIR)/summary.txt; \
	exit $$status

clean:
	rm -rf build
