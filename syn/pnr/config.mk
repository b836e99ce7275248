# one unit of the design at a time, named by DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= aeg_cfg
export DESIGN_NICKNAME = $(DESIGN_NAME)

AEG_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES = $(addprefix $(AEG_HOME)/,$(shell grep -v -e '^\s*$$' -e '^\s*\#' -e '^\s*//' $(AEG_HOME)/rtl/aeg.f))
export VERILOG_INCLUDE_DIRS = $(AEG_HOME)/rtl/include
export SDC_FILE = $(AEG_HOME)/syn/pnr/unit.sdc

# ram macros behind the wrappers
AEG_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(AEG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AEG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
AEG_MACRO_UNITS = aeg_top aeg_rfa aeg_rqt aeg_hom aeg_snp
export CORE_UTILIZATION = $(if $(filter $(DESIGN_NAME),$(AEG_MACRO_UNITS)),40,50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# aeg_rse has 1,701 ports around a die of about 32 um a side, so pins take every track.
# aeg_rqt and aeg_top, with 4,029 and 4,469 pins on dies of about 276 and 530 um a side,
# keep them four tracks apart to leave the router room at the die edges
AEG_PIN_TRACKS = $(if $(filter $(DESIGN_NAME),aeg_rqt aeg_top),4,1)
export PLACE_PINS_ARGS = -min_distance $(AEG_PIN_TRACKS) -min_distance_in_tracks

# the reset reaches every register on one net until placement buffers it, so the floorplan's
# repair times data pins only
export PRE_FLOORPLAN_TCL = $(AEG_HOME)/syn/pnr/data_pins_only.tcl
export POST_FLOORPLAN_TCL = $(AEG_HOME)/syn/pnr/all_pins.tcl

# ports are timed from a register in the middle of the clock tree once the tree exists, so
# the clock tree step's repair runs in that hook after the delays are set again
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(AEG_HOME)/syn/pnr/port_reference.tcl

# hold is repaired to 10 ps, because routing moves the slack of short paths at the fast corner
# by a few picoseconds after the last repair
export HOLD_SLACK_MARGIN = 10

# slack by corner, unrouted nets and hold buffers for the summary
export POST_FINAL_REPORT_TCL = $(AEG_HOME)/syn/pnr/unit_report.tcl
