include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# UNIT
# One module of the block's synthesized netlist at the layout sizes, with the
# instances of other modules cut out by split.tcl. The flow starts from that
# netlist, so every unit is laid out with the parameters it has in the block.
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(BBK_UNITS_DIR)/$(UNIT).v

# The block's SDC with the unit as current design, written by the Makefile.
export SDC_FILE = $(WORK_HOME)/constraint.sdc

# CLOCK TREE
# The port clock follows the unit's own tree once it is built.
export PRE_CTS_TCL = $(BBK_ROOT)/syn/pnr/cts_latency.tcl

# PORTS
export PRE_FLOORPLAN_TCL = $(BBK_ROOT)/syn/pnr/die_size.tcl

# MACROS
export MACRO_PLACEMENT_TCL = $(BBK_ROOT)/syn/pnr/macro_grid.tcl
