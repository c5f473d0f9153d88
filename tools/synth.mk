# Synthesis at the slow corner, of cmr_top or of the unit named by TOP and SYNTH_F

TOP ?= cmr_top
TOP_F ?= rtl/top/top.f
SYNTH_F ?= $(TOP_F)
SYNTH_SDC ?= syn/cmr_top.sdc
GATESYN ?= gatesyn
# Top parameters as NAME=VALUE words, e.g. SYNTH_PARAMS=UCI_EN=1 for the base-station build
SYNTH_PARAMS ?=
# Builds that one "make synth" takes, each a set of top parameters with
# commas between its words, "default" for none. Without SYNTH_PARAMS the
# instance is synthesized in both builds, the phone build and the
# base-station build, and a unit in its default build.
SYNTH_BUILDS ?= $(if $(strip $(SYNTH_PARAMS)),$(subst $(space),$(comma),$(strip $(SYNTH_PARAMS))),\
	$(if $(filter cmr_top,$(TOP)),default UCI_EN=1,default))
comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: synth

# Each build's netlist must meet the clock: synth.sh fails on a negative slack
# or a failing endpoint (SYNTH_CHECK=1). Every build runs even if an earlier
# one failed.
synth:
	@status=0; \
	$(foreach build,$(SYNTH_BUILDS),GATESYN=$(GATESYN) SYNTH_CHECK=1 \
	  SYNTH_PARAMS='$(subst $(comma), ,$(filter-out default,$(build)))' \
	  bash tools/synth.sh $(TOP) $(SYNTH_F) $(SYNTH_SDC) || status=1;) \
	exit $$status
