export PLATFORM    = asap7

# BUILD SELECTION
# A unit other than gq_top is laid out alone with the same constraints, for
# builds too large for layout as a whole.
GQ_BUILD ?= default
GQ_UNIT ?= gq_top
export DESIGN_NAME     = $(GQ_UNIT)
export DESIGN_NICKNAME = $(GQ_UNIT)_$(GQ_BUILD)

# SOURCES
# The build file carries the RTL list, include path and top parameters. Its
# paths are relative to the repository root, so the flow must be started there.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES      = syn/fakeram_stubs.v
export SYNTH_SLANG_ARGS   = -f rtl/build_$(GQ_BUILD).f
export SDC_FILE           = syn/constraint.sdc

# SYNTHESIS
# Hierarchical synthesis keeps the modules marked keep_hierarchy, so the
# decision, permit and TMR copies are not merged into one set of flops.
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS  = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib))
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# UNIT SETTINGS
# A ring alone takes the parameters of the deepest ring of the default build
# (layer 5, 512 words behind one port), which holds the most macros. The
# shallower rings differ from it only in depth.
ifeq ($(GQ_UNIT),gq_hist_ring)
export SYNTH_SLANG_ARGS += -GDEPTH=512 -GSLOT_W=6 -GCAV_BASE=0
endif

# The voter is mostly pins (three decision copies in, the voted set out), so
# its core is sized by the pin count rather than by its cells. The backstop
# has the same problem, since its 879 pins do not fit around a die at 40 %.
ifneq ($(filter $(GQ_UNIT),gq_vote gq_backstop),)
export CORE_UTILIZATION = 15
endif

# Units with RAM macros repair their clock wires and hold in their own step
# after clock tree synthesis (see cts_macro.tcl).
ifneq ($(filter $(GQ_UNIT),gq_hist_ring gq_pm_mem gq_wstore_bank),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = syn/cts_macro.tcl
endif

# The deepest ring and the weight bank came out of detailed routing 5.4 ps and
# 2.0 ps short of BC hold at their macro write-data pins, so their hold repairs
# aim 20 ps past zero to leave room for the routed parasitics.
ifneq ($(filter $(GQ_UNIT),gq_hist_ring gq_wstore_bank),)
export HOLD_SLACK_MARGIN = 20
endif
