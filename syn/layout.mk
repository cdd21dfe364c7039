syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= rsp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(syn_dir)$(if $(filter rsp_top,$(DESIGN_NAME)),rsp_top.sdc,rsp_unit.sdc)

# MACROS
ram_macros = fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ram_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ram_macros),$(LIB_DIR)/$(macro).lib)

# The RAM macros have abstracts only, so their cells stay empty in the GDS.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The halos take about 120,000 um2 beside the macros, so the core is grown to keep
# the standard cells under the placement density.
# The port 4 attachment has about 1,300 port bits around 67 um2 of logic, and its
# port buffers alone would fill a core sized at 45 %.
ifeq ($(DESIGN_NAME),rsp_attach_mux)
export CORE_UTILIZATION ?= 20
endif
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Every RAM macro has its signal pins on one vertical edge, on M4 at every third
# track. A 2 um halo left too few M5 tracks for the register files' 211 pins, so
# the halo is widened at the sides. The edges above and below carry no pins.
export MACRO_PLACE_HALO = 6 3

# PINS
# Units have several thousand port bits on a small core, so pins go on two layers
# each way at every track.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# PIN ACCESS
# The register file abstract has wide M4 power rails 24 nm inside its pin ends, so
# any via centred on a pin breaks their spacing. Via cuts are blocked over the pin
# column, and the router enters each pin on M4 from outside the macro.
export PRE_DETAIL_ROUTE_TCL = $(syn_dir)layout_pin_access.tcl

# TIMING REPAIR
# Hold is repaired with margin, because repair works on wires estimated from global
# routing and the final timing uses extracted ones.
export HOLD_SLACK_MARGIN = 20

# After detailed routing the script below runs the hold repair on extracted wires
# that ROUTE_REPAIR_TCL names, because the estimate above misses the bank address
# nets of the shared buffer by up to 48 ps. It then removes the pin access
# obstructions and checks the whole routed layout into 5_route_drc.rpt.
export POST_DETAIL_ROUTE_TCL = $(syn_dir)layout_route_check.tcl

# The reset ports drive their registers without buffers until placement.
export PRE_FLOORPLAN_TCL = $(syn_dir)layout_reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(syn_dir)layout_reset_timed.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(syn_dir)layout_signoff.tcl
