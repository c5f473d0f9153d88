# Release flow (make pnr): gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck and Poppy

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_BUILD := build/pnr
PNR_CORES ?= 4
PNR_SYNTH_THREADS ?= 4
PNR_EQ_BUDGET_S ?= 3600

# Blocks that are laid out, and the file list of each
PNR_TOPS ?= cmr_top
PNR_F_cmr_top := rtl/top/top.f
PNR_F_cmr_scl_core := rtl/scl/scl.f
PNR_F_cmr_code_constructor := rtl/code/code.f
PNR_F_cmr_rate_recovery := rtl/rate/rate.f
PNR_F_cmr_sched := rtl/sched/sched.f
PNR_F_cmr_result := rtl/result/result.f
PNR_F_cmr_regs := rtl/regs/regs.f
PNR_F_cmr_softbit_buf := rtl/top/top.f

# Gate-level simulation: four states from unknown, cells without timing
PNR_GATE_SIM_RUN = $(POPPY) sim -f {filelist} --top {top} --seed {seed} -nospecify {plusargs}
PNR_GATE_TEST ?= regs

.PHONY: pnr pnr-blocks pnr-gate pnr-check $(addprefix pnr-block-,$(PNR_TOPS))

# Every block runs to the end even if an earlier one failed, so that the
# check sees them all. The check fails on any miss.
pnr:
	-$(MAKE) -k pnr-blocks
	-$(MAKE) pnr-gate
	$(MAKE) pnr-check

pnr-blocks: $(addprefix pnr-block-,$(PNR_TOPS))

$(addprefix pnr-block-,$(PNR_TOPS)): pnr-block-%:
	@test -n "$(PNR_F_$*)" || { echo "pnr: no file list for $*"; exit 1; }
	NUM_CORES=$(PNR_CORES) SYNTH_THREADS=$(PNR_SYNTH_THREADS) EQ_BUDGET_S=$(PNR_EQ_BUDGET_S) \
	  LAYPNR=$(LAYPNR) EQCHECK=$(EQCHECK) GATESYN=$(GATESYN) PNR_BUILD=$(PNR_BUILD) \
	  bash tools/pnr.sh $* $(PNR_F_$*) synth layout equivalence

# The synthesized instance in the simulator: one top-level test, and reset from
# unknown state. The instance is synthesized here if no block run did it.
pnr-gate:
	test -s $(PNR_BUILD)/synth/cmr_top/cmr_top.v || \
	  SYNTH_THREADS=$(PNR_SYNTH_THREADS) GATESYN=$(GATESYN) PNR_BUILD=$(PNR_BUILD) \
	  bash tools/pnr.sh cmr_top rtl/top/top.f synth
	PNR_BUILD=$(PNR_BUILD) bash tools/pnr.sh cmr_top rtl/top/top.f gate
	rm -rf $(PNR_BUILD)/tests
	CMR_SIM_RUN='$(PNR_GATE_SIM_RUN)' $(PYTHON) scripts/run_tests.py --sim event --jobs 2 \
	  --build-root $(PNR_BUILD)/tests --suite dv/gate/netlist_top --only $(PNR_GATE_TEST)
	CMR_SIM_RUN='$(PNR_GATE_SIM_RUN)' $(PYTHON) scripts/run_tests.py --sim event --jobs 1 \
	  --build-root $(PNR_BUILD)/tests --suite dv/gate/netlist_reset

pnr-check:
	$(PYTHON) scripts/check_pnr.py --build $(PNR_BUILD) $(addprefix --top ,$(PNR_TOPS)) --gate \
	  --json $(PNR_BUILD)/signoff.json
