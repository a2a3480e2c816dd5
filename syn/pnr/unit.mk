include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# UNIT
# One unit is the top, with the layout sizes of the block and the defaults of
# bbk_top for every other size. The unit derives its own widths from these, as
# it does inside bbk_top.
BBK_LAYOUT_SIZES := $(VERILOG_TOP_PARAMS)
BBK_DEFAULT_SIZES := $(shell sed -n 's/^ *parameter *\([A-Z_]*\) *= *\([0-9]*\).*/\1 \2/p' $(BBK_ROOT)/rtl/bbk_top.v)

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS := $(shell echo $(BBK_DEFAULT_SIZES) $(BBK_LAYOUT_SIZES) | awk '{ \
  for (i = 1; i < NF; i += 2) { if (!($$i in size)) order[++count] = $$i; size[$$i] = $$(i + 1) } \
  for (i = 1; i <= count; i++) printf "%s %s ", order[i], size[order[i]] }')

# The block's SDC with the unit as current design, written by the Makefile.
export SDC_FILE = $(WORK_HOME)/constraint.sdc
