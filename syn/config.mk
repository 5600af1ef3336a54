export PLATFORM    = asap7
export DESIGN_NAME ?= alb_pcu
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# SOURCES AND CONSTRAINTS
export VERILOG_FILES = $(addprefix $(SYN_DIR)/../,$(shell grep -hv '^-f' $(RTL_DIR)/alb_pcu_syn.f $(RTL_DIR)/alb_pcu_units.f))
export SDC_FILE      = $(SYN_DIR)/constraints.sdc

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     ?= 0.60

# The policy unit is mostly its two patch RAMs, each 84 um tall, so its die
# is sized to take them standing side by side.
ifeq ($(DESIGN_NAME),alb_policy)
export CORE_UTILIZATION = 30
endif

# The visit unit holds four 2048x39 macros, each 167 um tall, which need a die
# taller than their own height plus the halo.
ifeq ($(DESIGN_NAME),alb_visit)
export CORE_UTILIZATION = 30
endif

# Small units such as alb_arb have more ports than a die of their cell area
# has pin places on every second track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired to 20 ps past zero before routing, so that routed wires
# and the fast corner's extraction do not bring ends back under it.
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL      = $(SYN_DIR)/post_cts.tcl
