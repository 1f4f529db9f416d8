# Rurutu-LLC layout settings

RL_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RL_BUILD  ?= small
RL_UNIT   ?= rl_llc_$(RL_BUILD)
RL_SYNTH  ?= $(RL_ROOT)/build/synth/$(RL_BUILD)

export PLATFORM     = asap7
export DESIGN_NAME  = $(RL_UNIT)
export FLOW_VARIANT = $(RL_BUILD)

# Start from the synthesized netlist; the sources are listed for reference only
export VERILOG_FILES       = $(addprefix $(RL_ROOT)/,$(shell cat $(RL_ROOT)/rtl/rl_$(RL_BUILD).f))
export SYNTH_NETLIST_FILES = $(RL_SYNTH)/$(DESIGN_NAME).v
export SDC_FILE            = $(RL_ROOT)/syn/rl_llc.sdc

# Macros picked by the RAM wrappers for each build; a unit passes its own list
RL_MACROS_small = fakeram_256x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 \
                  fakeregfile_32x46
RL_MACROS_large = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
RL_MACROS      ?= $(RL_MACROS_$(RL_BUILD))

export ADDITIONAL_LEFS = $(RL_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(RL_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

# Time setup at the slow corner and hold at both
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Pad hold by 20 ps before routing, because routed wires at BC took up to 4 ps of it back
export HOLD_SLACK_MARGIN = 20

# Repair after the clock tree in syn/pnr_cts.tcl instead of the flow, because the port delays
# must first be counted from the tree (syn/pnr_ports.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(RL_ROOT)/syn/pnr_cts.tcl

# Repair setup to 20 ps as well, because hold buffers on input paths take setup slack at WC, and
# the routed small data array once ended 0.24 ps short on such a path
export SETUP_SLACK_MARGIN = 20

# Size the small build's die for its macros, about 262,000 um2 or 375,000 um2 with their halos,
# and about 43,000 um2 of standard cells at 60 % density
ifeq ($(RL_UNIT),rl_llc_small)
export DIE_AREA         = 0 0 800 800
export CORE_AREA        = 5 5 795 795
else
export CORE_UTILIZATION = $(or $(RL_UTILIZATION),40)
endif
export PLACE_DENSITY    = 0.60

# Let pins take every track, because the mesh port's 256-bit channels give it more pins than
# a die of its cell area has positions for at every second track
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACE_HALO = 2 2

# The macros have abstract views only
export GDS_ALLOW_EMPTY = fake.*

# Put the pin edge of each macro on a track (syn/pnr_macros.tcl)
export POST_MACRO_PLACE_TCL = $(RL_ROOT)/syn/pnr_macros.tcl
