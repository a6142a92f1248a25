# Layout of the default build on ASAP7 with the stock OpenROAD flow

RBL_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = rbl_psm
export DESIGN_NICKNAME = rbl_psm

# Sources in the order of the file list, package first
export VERILOG_FILES = $(addprefix $(RBL_HOME)/rtl/,$(shell sed -e '/^\/\//d' -e '/^ *$$/d' \
  $(RBL_HOME)/rtl/rbl_psm.f))
export SDC_FILE = $(RBL_HOME)/syn/rbl_psm.sdc

# Sign-off at both corners, with the slow one driving the optimization
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# The resets are timed from clock tree synthesis on, once they are buffered
export PRE_CTS_TCL = $(RBL_HOME)/syn/time_resets.tcl

# Per-corner and per-clock slack for the sign-off table
export POST_FINAL_REPORT_TCL = $(RBL_HOME)/syn/signoff_report.tcl
