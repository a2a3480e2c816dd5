include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# UNIT
# One unit is the top, with the sizes that bbk_top has by default. The unit
# declares the same parameter names and derives the rest itself, and the front
# end ignores a size that the unit does not declare.
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^ *parameter *\([A-Z_]*\) *= *\([0-9]*\).*/\1 \2/p' $(BBK_ROOT)/rtl/bbk_top.v)

# The block's SDC with the unit as current design, written by the Makefile.
export SDC_FILE = $(WORK_HOME)/constraint.sdc
