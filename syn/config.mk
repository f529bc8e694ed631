# Collioure-QLDPC layout settings for the stock OpenROAD flow

CQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = cq_top
export DESIGN_NICKNAME = cq_top

# The netlist comes from make synth through SYNTH_NETLIST_FILES
export VERILOG_FILES = $(CQ_ROOT)/rtl/cq_top.sv
export SDC_FILE = $(CQ_ROOT)/syn/cq_top.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS ?=
export ADDITIONAL_LEFS ?=
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Timing repair margins in ps
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 10
