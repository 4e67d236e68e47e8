# DESIGN_NAME, clb_large or clb_small, is given by the make call
export PLATFORM = asap7

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))clb.sdc)

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export HOLD_SLACK_MARGIN = 10
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))signoff.tcl)
