export DESIGN_NICKNAME = bbk_top_pnr
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# REDUCED SIZE
# Two ports, 64 slots and 8 lanes keep the arithmetic within what the flow
# routes here. Every size is a parameter of bbk_top, so this is the same RTL.
export VERILOG_TOP_PARAMS = PORTS 2 SLOTS 64 LANES 8

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.50

# SIGN-OFF REPORT
# Worst slack at both corners and the unrouted net count, which
# syn/pnr_report.py checks after the flow.
export POST_FINAL_REPORT_TCL = $(BBK_ROOT)/syn/pnr/corners.tcl
