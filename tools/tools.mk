# Commands of the team's own tools. The rest of the flow names only these variables.

# Second simulator, used by the test runner as SIM_ALT
SIM_ALT := $(CURDIR)/tools/sim_alt.sh
export SIM_ALT

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB = gatesyn lint --top cal_top --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model))

TOOL_VERSIONS = gatesyn --version; laypnr -version 2>/dev/null | head -1; poppy --version; eqcheck --version

# Synthesis of one build: the script takes FILELIST OUTDIR THREADS and reads
# libraries and constraints from the variables that syn/asap7.mk exports.
SYNTH = gatesyn tools/synth.tcl
# Summary of the synthesis reports; fails on a missing report or unparsed line
SYNTH_REPORT = python3 tools/synth_report.py

# Place and route: the OpenROAD flow runs with this binary in place of openroad
PNR_OPENROAD_EXE = $(shell command -v laypnr)
# Equivalence of one unit's netlist with its RTL: TOP NETLIST STAGES WORKDIR [NAME=VALUE..]
EQUIV_UNIT = tools/eqcheck_unit.sh
# Netlist tests of the small build: MODE NETLIST WORKDIR, MODE smoke or reset
GATESIM = tools/gatesim.sh
