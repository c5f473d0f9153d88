# Commands of the team's simulator and synthesis tool, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn

# Event simulator: compile and run one test from a random start state in the DUT
CMR_SIM_RUN = $(POPPY) sim -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {plusargs}
export CMR_SIM_RUN

# Synthesis lint of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(GATESYN) lint --top cmr_top --rules chip --no-latches

# Tool versions for the run log
TOOL_VERSIONS_CMD = $(POPPY) --version; $(GATESYN) --version
