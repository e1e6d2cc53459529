# Longer mixed random runs, outside CI. The seeds are in dv/tests/long.txt.
LONG_TXNS ?= 800
LONG_ROUNDS ?= 10
LONG_SIM ?= verilator
LONG_JOBS ?= 2

.PHONY: test-long

test-long:
	python3 dv/run_tests.py --sim $(LONG_SIM) --only top --jobs $(LONG_JOBS) --top-compile-jobs $(LONG_JOBS) \
	  --list dv/tests/long.txt --run-timeout 7200 \
	  --plusarg +mixed_txns=$(LONG_TXNS) --plusarg +mixed_rounds=$(LONG_ROUNDS)
