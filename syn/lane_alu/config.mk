export PLATFORM = asap7
export DESIGN_NAME = bbk_lane_alu
export DESIGN_NICKNAME = bbk_lane_alu

LANE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# SOURCES
export VERILOG_FILES = $(LANE_ROOT)/rtl/lanes/bbk_fp32_add.v $(LANE_ROOT)/rtl/lanes/bbk_lane_alu.v
export VERILOG_INCLUDE_DIRS = $(LANE_ROOT)/rtl
export SDC_FILE = $(LANE_ROOT)/syn/lane_alu/constraint.sdc

# FRONT END
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export TMPDIR = /tmp

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.65
