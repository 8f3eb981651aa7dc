# fdsp_l1d layout on ASAP7

export DESIGN_NAME = fdsp_l1d
export PLATFORM = asap7

# Netlist and constraints of synthesis
PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))../..)
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/l1d/synth/fdsp_l1d.v
export SDC_FILE = $(PROJECT_DIR)/syn/fdsp_l1d.sdc

# RAM macros: eight byte lanes for each bank and one macro for each tag copy and way
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_512x8.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Setup at the slow corner, hold at the fast one. The macros have one Liberty file, used at both,
# and come after the cells, whose time unit (ps) the reports use.
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.2

# Repair hold with the cluster's margin, which routing ate into there
export HOLD_SLACK_MARGIN = 15

# Figures for the report reader
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/figures.tcl
