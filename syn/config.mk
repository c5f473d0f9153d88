# Layout settings of the OpenROAD flow for cmr_top or one of its units, ASAP7

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= cmr_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Netlist and constraints
# The flow starts from the netlist of our own synthesis step, so its own
# synthesis never runs. PNR_BUILD is where that step left the netlist.
PNR_BUILD ?= $(PROJECT_ROOT)/build/pnr
export SYNTH_NETLIST_FILES ?= $(PNR_BUILD)/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_ROOT)/syn/cmr_top.sdc

# SRAM macros
# Every macro that the RAM wrappers can pick. A unit that uses fewer simply
# leaves the rest unplaced.
MACROS = \
	fakeram_512x8 \
	fakeram7_256x32 \
	fakeram7_128x64 \
	fakeram7_64x256 \
	fakeram7_256x256 \
	fakeram7_2048x39 \
	fakeregfile_32x46 \
	fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Repair works at the slow corner. Both corners are timed, so hold is
# repaired and signed off at the fast one as well. The macros have one
# Liberty view (typical), which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The whole instance takes a larger die and wider macro channels, because at
# 45 % with 2 um halos global routing failed between the soft-bit bank macros.
ifeq ($(DESIGN_NAME),cmr_top)
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO ?= 4 4
endif
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# Unit settings
# A unit alone can have more ports than its die has places for pins, because
# its buses to the neighbours are wide. The result unit (about 5,000 ports),
# the SC pre-screen (about 4,200 on a die of some 92 um) and the SCL PE array
# (about 1,600 on a die of some 44 um) put pins on every track. The code constructor (about 17,800) and the CRC tracker (about 5,800
# on some 69 um) put them on every track of two layers in each direction.
PINS_EVERY_TRACK = cmr_result cmr_screen cmr_scl_pe_array
PINS_TWO_LAYERS = cmr_code_constructor cmr_crc_tracker
ifneq ($(filter $(PINS_EVERY_TRACK) $(PINS_TWO_LAYERS),$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifneq ($(filter $(PINS_TWO_LAYERS),$(DESIGN_NAME)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Registered outputs need hold delay at BC, because a unit's own clock tree
# reaches its registers sooner there than the 275 ps at which its outputs are
# captured. The flow repairs hold after global route, on wires estimated from
# the global routes, and the sign-off times the extracted wires. At BC the
# estimate puts the tree some 20 ps later than the extraction does (in the
# soft-bit buffer 211.9 ps against 189.5 ps at the register of o_disc_drop),
# and an output loses all of that, while a path between two registers of the
# tree loses little. So a unit whose outputs met hold by a few ps after global
# route can miss it after detailed route, and its repair aims further. In the
# node unit, the partial sums, the scheduler and the SCL controller 20 ps was
# enough. The SCL controller, the SCL information bits
# and the register block need more hold buffers than the flow's repair may add
# (a fifth of the instances), so they get a pass of their own after the clock
# tree and a core with room for them.
ifneq ($(filter cmr_scl_node cmr_scl_psum cmr_sched cmr_scl_ctrl,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 20
endif
ifneq ($(filter cmr_scl_ctrl cmr_scl_info cmr_regs,$(DESIGN_NAME)),)
export POST_CTS_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
endif
ifeq ($(DESIGN_NAME),cmr_scl_ctrl)
export CORE_UTILIZATION = 25
endif
ifneq ($(filter cmr_scl_info cmr_regs,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 35
endif

# The code constructor now has about 17,800 ports, a fifth more than in
# release 1.2, on a die of about the same size. At 45 % the router left one
# short between two output pins on M7 at the die edge, so it takes a larger
# die, with about as many pins per track as it had then. On that die its
# registered outputs met hold after global route with 20 ps to spare and
# missed it at BC after detailed route by up to 8.4 ps. The soft-bit buffer
# missed by 6.3 ps on o_disc_drop with 20 ps. Both repairs aim 50 ps further.
ifeq ($(DESIGN_NAME),cmr_code_constructor)
export CORE_UTILIZATION = 30
endif
ifneq ($(filter cmr_code_constructor cmr_softbit_buf,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 50
endif

# Sign-off report, written after the flow's own final report
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/signoff.tcl
