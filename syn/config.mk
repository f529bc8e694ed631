# Collioure-QLDPC layout settings for the stock OpenROAD flow

CQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design to lay out: reduced (the reduced build), proc (one full-size window processor)
# or full (the shipped build)
PNR_DESIGN ?= reduced

export PLATFORM = asap7
export DESIGN_NICKNAME = $(PNR_DESIGN)

# The netlist comes from synthesis through SYNTH_NETLIST_FILES
export SDC_FILE = $(CQ_ROOT)/syn/cq_top.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS ?=
export ADDITIONAL_LEFS ?=
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

ifeq ($(PNR_DESIGN),reduced)
export DESIGN_NAME = cq_top
export VERILOG_FILES = $(CQ_ROOT)/rtl/cq_top.sv
export CORE_UTILIZATION = 40
else ifeq ($(PNR_DESIGN),proc)
export DESIGN_NAME = cq_window_proc
export VERILOG_FILES = $(CQ_ROOT)/rtl/cq_window_proc.sv
# Size the die for the 3,088 pins rather than for the cells. Pins take two tracks of
# 48 nm each on the 440 um edge, which leaves a third of the edge free.
export DIE_AREA = 0 0 110 110
export CORE_AREA = 2 2 108 108
else ifeq ($(PNR_DESIGN),full)
export DESIGN_NAME = cq_top
export VERILOG_FILES = $(CQ_ROOT)/rtl/cq_top.sv
# A denser core shortens the processors' read paths through the store, which cross the die
export CORE_UTILIZATION = 50

# Keep the units of the netlist apart through the layout, because the routed netlist is too
# large for one equivalence run and is proved unit by unit
export OPENROAD_HIERARCHICAL = 1

# Place without timing. The timing-driven placer buffers nets across the ports of the kept
# units, and in the reduced build the written netlist then drove one processor output with the
# wrong polarity and left its load in the store undriven.
export GPL_TIMING_DRIVEN = 0

# Bin queue register files. The macros are placed in one column by the script below, with
# 4 um beside them to leave tracks free for the 152 pins on their left edge.
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACEMENT_TCL = $(CQ_ROOT)/syn/macro_place.tcl
export MACRO_PLACE_HALO = 4 2
else
$(error PNR_DESIGN must be reduced, proc or full, not '$(PNR_DESIGN)')
endif

# Timing repair margins in ps. The shipped build's repairs before routing aim 100 ps past the
# clock, because its longest wires lose about that much once they are routed.
export SETUP_SLACK_MARGIN = 0
ifeq ($(PNR_DESIGN),full)
export SETUP_SLACK_MARGIN = 100
endif
export HOLD_SLACK_MARGIN = 10

# Per-corner slack and routing figures for the report check
export POST_FINAL_REPORT_TCL = $(CQ_ROOT)/syn/signoff_report.tcl
