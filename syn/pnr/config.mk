# Stock OpenROAD flow, one unit at reduced size (sbr_ctl, P = 8, metro).
# Run from the repository root:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk WORK_HOME=build/syn/pnr NUM_CORES=2
# SBR_UNIT names the unit folder; SBR_TOP and SBR_PARAMS select a module of that folder as the
# top, for example SBR_UNIT=dmap SBR_TOP=sbr_dmap_lane SBR_PARAMS= for one demapper lane.
# syn/pnr/pieces holds tops that join two modules of a unit as the unit connects them.
SBR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SBR_UNIT ?= ctl

export PLATFORM = asap7
SBR_TOP ?= sbr_$(SBR_UNIT)
SBR_PARAMS ?= P 8 VARIANT 0 NTAPS 15

export DESIGN_NAME = $(SBR_TOP)
export DESIGN_NICKNAME = $(SBR_TOP)_p8

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export VERILOG_FILES = $(sort $(wildcard $(SBR_ROOT)/rtl/common/*.v)) \
  $(sort $(wildcard $(SBR_ROOT)/rtl/$(SBR_UNIT)/*.v)) \
  $(wildcard $(SBR_ROOT)/syn/pnr/pieces/sbr_$(SBR_UNIT)_*.v)
export VERILOG_INCLUDE_DIRS = $(SBR_ROOT)/rtl/include $(SBR_ROOT)/rtl/common
export VERILOG_TOP_PARAMS = $(SBR_PARAMS)
export SDC_FILE = $(SBR_ROOT)/syn/sbr.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# worst slack per corner into reports/.../6_corners.rpt
export POST_FINAL_REPORT_TCL = $(SBR_ROOT)/syn/pnr/corners.tcl
