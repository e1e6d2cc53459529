EQY_PROOFS ?= chan6 chan3 ns pipe_chan6 pipe_chan3 pipe_ns
EQY_TIME_LIMIT ?= 600
EQY_DIR ?= build/eqy

.PHONY: eqy
eqy:
	@RESULTS=$(RESULTS) formal/eqy/run_eqy.sh $(EQY_DIR) $(EQY_TIME_LIMIT) $(EQY_PROOFS)
