# Release flow (make pnr): gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck and Poppy

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
# Builds that a plain "make pnr" signs off, each in a build folder of its own:
# the phone build with every block, and the base-station build with the
# blocks that UCI_EN changes. A unit without UCI_EN is the same in both builds,
# so its phone run stands for both. "make pnr PNR_BUILDS=base_station" runs one.
PNR_BUILDS ?= phone base_station
PNR_PARAMS_phone :=
PNR_PARAMS_base_station := UCI_EN=1
PNR_UCI_UNITS ?= cmr_sched cmr_result cmr_rate_recovery cmr_code_constructor cmr_regs \
	cmr_scl_ctrl cmr_scl_llr_mem cmr_scl_node
PNR_TOPS_phone = $(PNR_TIMING_TOPS) $(PNR_UNITS)
PNR_TOPS_base_station = $(PNR_TIMING_TOPS) $(PNR_UCI_UNITS)
# Blocks of one build that run side by side (make -j), each with PNR_CORES
# threads
PNR_JOBS ?= 2

# Top parameters as NAME=VALUE words, e.g. PNR_PARAMS=UCI_EN=1 for the
# base-station build, which then has a build folder of its own
# (build/pnr_UCI_EN1)
PNR_PARAMS ?=
PNR_BUILD := build/pnr$(subst =,,$(addprefix _,$(PNR_PARAMS)))
PNR_CORES ?= 4
PNR_SYNTH_THREADS ?= 4
PNR_EQ_BUDGET_S ?= 3600

# Blocks that are laid out, and the file list of each
# The whole instance is the timing layout of the paths between units. Its
# routed netlist is too large for eqcheck, so it is not proved: the proofs are
# made unit by unit, on every unit and every SCL sub-unit laid out alone. The
# SCL core's own glue is proved on its synthesis netlist with the sub-units
# as black boxes, and runs whenever an SCL sub-unit does.
PNR_TIMING_TOPS ?= cmr_top
PNR_SCL_UNITS ?= cmr_scl_ctrl cmr_scl_llr_mem cmr_scl_psum cmr_scl_pe_array cmr_scl_node \
	cmr_path_sorter cmr_scl_info cmr_crc_tracker
PNR_UNITS ?= cmr_sched cmr_result cmr_rate_recovery cmr_code_constructor cmr_regs cmr_softbit_buf \
	cmr_screen $(PNR_SCL_UNITS)
PNR_TOPS ?= $(PNR_TIMING_TOPS) $(PNR_UNITS)
# The glue of the instance (the wires between its units and the OR of their
# event lines) is proved in the same way, with its eight units as boxes,
# whenever the instance is laid out.
PNR_GLUE ?= $(if $(filter $(PNR_TIMING_TOPS),$(PNR_TOPS)),cmr_top) \
	$(if $(filter $(PNR_SCL_UNITS),$(PNR_TOPS)),cmr_scl_core)
PNR_BOXES_cmr_scl_core := $(PNR_SCL_UNITS)
PNR_BOXES_cmr_top := cmr_regs cmr_sched cmr_softbit_buf cmr_rate_recovery cmr_code_constructor \
	cmr_screen cmr_scl_core cmr_result

PNR_F_cmr_top := rtl/top/top.f
PNR_F_cmr_scl_core := rtl/scl/scl.f
PNR_F_cmr_code_constructor := rtl/code/code.f
PNR_F_cmr_rate_recovery := rtl/rate/rate.f
PNR_F_cmr_sched := rtl/sched/sched.f
PNR_F_cmr_result := rtl/result/result.f
PNR_F_cmr_regs := rtl/regs/regs.f
PNR_F_cmr_softbit_buf := rtl/top/top.f
PNR_F_cmr_screen := rtl/top/top.f
$(foreach unit,$(PNR_SCL_UNITS),$(eval PNR_F_$(unit) := rtl/scl/scl.f))

# Steps of each block: the timing layouts have no proof
PNR_STEPS = $(if $(filter $1,$(PNR_TIMING_TOPS)),synth layout,synth layout equivalence)

# Proof settings of a block, where its default does not decide. PNR_EQ_RESET_<top>
# names the reset for the checker (NAME=LEVEL), and PNR_EQ_BUDGET_S_<top>
# overrides the budget.

# Gate-level simulation: four states from unknown, cells without timing
PNR_GATE_SIM_RUN = $(POPPY) sim -f {filelist} --top {top} --seed {seed} -nospecify {plusargs}
PNR_GATE_TEST ?= regs
# Wall-time limit in seconds of the vector writer and of each test. The writer of the
# instance suite writes every case, not only PNR_GATE_TEST, and on a busy
# machine that alone can pass the runner's default of 1,200 s.
PNR_GATE_TIMEOUT ?= 1200
# The base-station build has testbenches of its own that read its netlist
PNR_GATE_DIR ?= $(if $(filter UCI_EN=1,$(PNR_PARAMS)),dv/gate_bs,dv/gate)

.PHONY: pnr pnr-one pnr-blocks pnr-gate pnr-check $(addprefix pnr-block-,$(PNR_TOPS)) \
	$(addprefix pnr-glue-,$(PNR_GLUE))

# Each build runs to its end even if the other failed, and pnr fails if the
# check of either found a miss
pnr:
	@status=0; \
	$(foreach build,$(PNR_BUILDS),$(MAKE) pnr-one PNR_PARAMS='$(PNR_PARAMS_$(build))' \
	  PNR_TOPS='$(PNR_TOPS_$(build))' || status=1;) \
	exit $$status

# One build. Every block runs to the end even if an earlier one failed, so
# that the check sees them all. The check fails on any miss.
pnr-one:
	-$(MAKE) -k -j $(PNR_JOBS) pnr-blocks
	-$(MAKE) pnr-gate
	$(MAKE) pnr-check

pnr-blocks: $(addprefix pnr-block-,$(PNR_TOPS)) $(addprefix pnr-glue-,$(PNR_GLUE))

PNR_ENV = NUM_CORES=$(PNR_CORES) SYNTH_THREADS=$(PNR_SYNTH_THREADS) \
	EQ_BUDGET_S=$(or $(PNR_EQ_BUDGET_S_$1),$(PNR_EQ_BUDGET_S)) EQ_RESET='$(PNR_EQ_RESET_$1)' \
	LAYPNR=$(LAYPNR) EQCHECK=$(EQCHECK) GATESYN=$(GATESYN) PNR_BUILD=$(PNR_BUILD) \
	PNR_PARAMS='$(PNR_PARAMS)'

$(addprefix pnr-block-,$(PNR_TOPS)): pnr-block-%:
	@test -n "$(PNR_F_$*)" || { echo "pnr: no file list for $*"; exit 1; }
	$(call PNR_ENV,$*) bash tools/pnr.sh $* $(PNR_F_$*) $(call PNR_STEPS,$*)

$(addprefix pnr-glue-,$(PNR_GLUE)): pnr-glue-%:
	@test -n "$(PNR_BOXES_$*)" || { echo "pnr: no units to box in $*"; exit 1; }
	$(call PNR_ENV,$*) SYNTH_BLACKBOX='$(PNR_BOXES_$*)' BLOCK_NAME=$*_glue \
	  bash tools/pnr.sh $* $(PNR_F_$*) synth synth-equivalence

# The synthesized instance in the simulator: one top-level test, and reset from
# unknown state. The instance is synthesized here if no block run did it.
pnr-gate:
	rm -rf $(PNR_BUILD)/tests
	test -s $(PNR_BUILD)/synth/cmr_top/cmr_top.v || \
	  SYNTH_THREADS=$(PNR_SYNTH_THREADS) GATESYN=$(GATESYN) PNR_BUILD=$(PNR_BUILD) \
	  PNR_PARAMS='$(PNR_PARAMS)' bash tools/pnr.sh cmr_top rtl/top/top.f synth
	PNR_BUILD=$(PNR_BUILD) bash tools/pnr.sh cmr_top rtl/top/top.f gate
	CMR_SIM_RUN='$(PNR_GATE_SIM_RUN)' $(PYTHON) scripts/run_tests.py --sim event --jobs 2 \
	  --timeout $(PNR_GATE_TIMEOUT) --build-root $(PNR_BUILD)/tests \
	  --suite $(PNR_GATE_DIR)/netlist_top --only $(PNR_GATE_TEST)
	CMR_SIM_RUN='$(PNR_GATE_SIM_RUN)' $(PYTHON) scripts/run_tests.py --sim event --jobs 1 \
	  --timeout $(PNR_GATE_TIMEOUT) --build-root $(PNR_BUILD)/tests \
	  --suite $(PNR_GATE_DIR)/netlist_reset

pnr-check:
	$(PYTHON) scripts/check_pnr.py --build $(PNR_BUILD) \
	  $(addprefix --timing-top ,$(filter $(PNR_TIMING_TOPS),$(PNR_TOPS))) \
	  $(addprefix --top ,$(filter-out $(PNR_TIMING_TOPS),$(PNR_TOPS))) \
	  $(addprefix --glue ,$(PNR_GLUE)) --gate \
	  --json $(PNR_BUILD)/signoff.json
