# layout of one unit on ASAP7 under OpenROAD-flow-scripts; UNIT names the module
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_DIR)../syn/asap7.mk
export PLATFORM_DIR

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export SDC_FILE = $(abspath $(PNR_DIR)imc.sdc)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros
export ADDITIONAL_LEFS = $(SYN_MACRO_LEFS)
export ADDITIONAL_LIBS = $(SYN_MACRO_LIBS)
# The macros' pins line one long edge on M4, so each macro keeps 10 um
# beside it for their wires. Side by side at 2 um the router could not reach
# the pins that faced a neighbour.
export MACRO_PLACE_HALO = 10 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# hooks
export PRE_CTS_TCL = $(abspath $(PNR_DIR)cts.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(PNR_DIR)route.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_DIR)signoff.tcl)

# timing repair
export HOLD_SLACK_MARGIN = 10

# the partial-write merge has 1,635 port bits on 820 um2 of cells
ifeq ($(UNIT),imc_rmw)
  export CORE_UTILIZATION = 40
endif

# Pins take every track on the layout stage, because its 4,676 port bits
# need a 449 um edge at every second track and the cells fill a 70 um square.
ifeq ($(UNIT),imc_layout)
  export CORE_UTILIZATION = 40
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The metadata cache's macros block M1 to M4 over a sixth of its core, so its
# signals also take M8 and M9, and its core is filled to 25% (about 870 um square).
ifeq ($(UNIT),imc_meta_cache)
  export CORE_UTILIZATION = 25
  export MAX_ROUTING_LAYER = M9
  # The detailed router puts the clock's trunks on M8 and M9 even where their
  # global routes ran on M4 to M7, so the trunks are held to M8 and M9 from
  # global routing on. Estimates price those two layers (layer_rc.tcl), which
  # the platform leaves at zero.
  export MIN_CLK_ROUTING_LAYER = M8
  export LAYER_PARASITICS_FILE = $(abspath $(PNR_DIR)layer_rc.tcl)
  # Hold is repaired 70 ps past zero at global routing (route_hold.tcl) and
  # 40 ps at the clock-tree step. Detailed routing leaves 31 ps of the 70 at
  # the fast corner.
  export HOLD_SLACK_MARGIN = 40
  export PRE_GLOBAL_ROUTE_TCL = $(abspath $(PNR_DIR)route_hold.tcl)
endif

# the host port's 44 register files take about 40,000 um2 with their halos,
# beside 57,500 um2 of cells
ifeq ($(UNIT),imc_host_port)
  export CORE_UTILIZATION = 45
endif
