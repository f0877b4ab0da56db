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
# In the smallest units the hold buffers of the output ports outnumber the
# logic, and at 40 % they do not fit beside it.
ifneq ($(filter $(GQ_UNIT),gq_vote gq_backstop gq_reset_sync gq_regs_bank gq_permit \
  gq_timebase gq_outsched gq_arm gq_decide gq_refill),)
export CORE_UTILIZATION = 15
endif

# Hold is repaired after clock tree synthesis in a step of its own (see
# cts_hold.tcl), with a larger buffer budget than the flow allows.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = syn/cts_hold.tcl

# HOLD MARGIN
# Hold is repaired on estimated parasitics, and the routed wires then take a
# few picoseconds from it. The deepest ring and the weight bank missed BC hold
# by 5.4 ps and 2.0 ps at macro write-data pins that way, and the output ports,
# whose minimum delay leaves them about 100 ps to fill with hold buffers, by
# 1.1 ps in gq_permit. Every hold repair therefore aims 20 ps past zero.
export HOLD_SLACK_MARGIN = 20
