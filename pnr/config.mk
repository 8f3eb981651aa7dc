# fdsp_cluster layout on ASAP7

export DESIGN_NAME = fdsp_cluster
export PLATFORM = asap7

# Netlist and constraints of synthesis
PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/fdsp_cluster.v
export SDC_FILE = $(PROJECT_DIR)/syn/fdsp_cluster.sdc

# Setup at the slow corner, hold at the fast one
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.15

# Repair hold with a margin, because routed parasitics took the repaired
# paths of the first layout 1.4 ps below zero at the fast corner
export HOLD_SLACK_MARGIN = 15

# Figures for the report reader
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/figures.tcl
