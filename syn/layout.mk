syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= rsp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(syn_dir)rsp_top.sdc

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
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The reset ports drive their registers without buffers until placement.
export PRE_FLOORPLAN_TCL = $(syn_dir)layout_reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(syn_dir)layout_reset_timed.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(syn_dir)layout_signoff.tcl
