# =============================================================================
# config.mk : layout settings of one unit, ASAP7
# =============================================================================

ifeq ($(strip $(UNIT)),)
  $(error UNIT names the layout)
endif
ifeq ($(strip $(TOP)),)
  $(error TOP names the module of $(UNIT))
endif
ifeq ($(strip $(NETLIST)),)
  $(error NETLIST names the synthesized netlist of $(UNIT))
endif

LAYOUT_DIR                := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

# =============================================================================
# Design
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = $(TOP)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(NETLIST)
export VERILOG_FILES       = $(NETLIST)
export SDC_FILE            = $(LAYOUT_DIR)/eru.sdc

# =============================================================================
# Corners
# =============================================================================

export ADDITIONAL_LIBS     =
export ADDITIONAL_LEFS     =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan
# =============================================================================

# The trellis has about 21,000 ports on 19,000 um2 of cells. Pins take
# every track of two layers each way, so that the cells and not the ports
# set the die.
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# =============================================================================
# Profile RAM
# =============================================================================

# The profile store holds the platform's fakeram7_2048x39, which has a
# single Liberty model and takes it at both corners. The macro is 166.6 um
# tall, so the core is made tall enough for it with rows of more than 14 um
# above it, because shorter rows beside a macro get no taps.
ifeq ($(UNIT),eru_profile)
  export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
  export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
  export CORE_UTILIZATION  = 40
  export CORE_ASPECT_RATIO = 3
endif

# =============================================================================
# Steps
# =============================================================================

export PRE_CTS_TCL           = $(LAYOUT_DIR)/time_reset.tcl

# Hold is repaired to 40 ps above zero. The fast library's XOR2 and XNOR2
# cells have conditional arcs up to 33.4 ps slower than the unconditional
# arc that the timer drops, so every path needs that much beyond zero, and
# routing moves the clock trees of the BMU's skew line by a few picoseconds
# after repair.
export HOLD_SLACK_MARGIN     = 40
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/report.tcl

# IR drop is not part of unit sign-off and takes long on blocks this size.
export PWR_NETS_VOLTAGES   =
export GND_NETS_VOLTAGES   =
