# layout of one top of either build, named by DESIGN_NAME
PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PNR_HOME)/hd_doa_pnr.sdc

# corners
export CORNER = WC
export CORNERS = WC BC

# memory macros of the RAM wrapper
PNR_MACROS = fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.15

# the small build is too large to prove flat, so its units stay modules of their own through
# synthesis and layout and are proved one by one
ifeq ($(DESIGN_NAME),hd_doa_small)
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = hd_jobs hd_axi hd_e2e hd_cond hd_cov hd_qr hd_cb hd_match hd_peak \
	hd_safety hd_alive
endif
export OPENROAD_HIERARCHICAL = $(if $(SYNTH_KEEP_MODULES),1,0)
ifneq ($(SYNTH_KEEP_MODULES),)
export PRE_FLOORPLAN_TCL = $(PNR_HOME)/hold_module_outputs.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)/release_module_outputs.tcl
endif

# Pin access of the score RAMs, whose pins face a supply pin 24 nm away on M4. A halo of 2 um left
# their pin edge against the core edge or another macro and crowded the vias up from the pins.
ifneq ($(filter $(DESIGN_NAME),hd_doa_small hd_peak),)
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/score_ram_access.tcl
export MACRO_PLACE_HALO = 6 2
endif

# the stock flow repairs hold before detailed routing only, so it aims above zero
export HOLD_SLACK_MARGIN = 15

# per-corner slack and routing figures after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
