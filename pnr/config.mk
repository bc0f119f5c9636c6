# Maceio-IPsec block layout on ASAP7

# Block and top, given by the caller
PNR_BLOCK ?= $(error PNR_BLOCK is not set)
PNR_TOP ?= $(error PNR_TOP is not set)
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export SDC_FILE = $(PNR_ROOT)/syn/mcx.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC

# Every RAM macro that the wrappers can place
MACRO_NAMES := $(basename $(filter fakeram7_% fakeregfile_%,$(notdir $(shell cat $(PNR_ROOT)/rtl/macros.f))))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(name).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Every macro pin sits on one edge, so the macro placer keeps 12 um between neighbouring macros
# for their pin wires, while the cell keep-out stays at the halo above
export RTLMP_ARGS = -halo_width 6 -halo_height 2

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Floorplan size, and reset out of timing until placement buffers it
export PRE_FLOORPLAN_TCL = $(PNR_ROOT)/pnr/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(PNR_ROOT)/pnr/floorplan_post.tcl

# Summary by corner for the report script
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/final_summary.tcl

# Port delays from a register of the block from the clock tree on. The clock tree step's own
# repair is skipped and run in the hook after the tree, where the register is picked again by
# its arrival on the built tree.
export PRE_CTS_TCL = $(PNR_ROOT)/pnr/port_reference.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_ROOT)/pnr/cts_post.tcl

# Hold repair after global routing without the flow's buffer limit
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/pnr/global_route_post.tcl

# Repair on the extracted wires of a routed block that misses
export POST_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/detail_route_post.tcl
