export PLATFORM = asap7
export DESIGN_NAME = bbk_top
export DESIGN_NICKNAME ?= bbk_top

BBK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SOURCES
# The file list is expanded here because the flow takes plain file names.
BBK_FILES := $(shell cd $(BBK_ROOT) && echo rtl/bbk_syn.f | awk 'function scan(name, text, part) { \
  while ((getline text < name) > 0) { sub(/\/\/.*/, "", text); split(text, part, " "); \
    if (part[1] == "-f") scan(part[2]); else if (part[1] != "" && part[1] !~ /^[+-]/) print part[1] } \
  close(name) } { scan($$0) }')
export VERILOG_FILES = $(addprefix $(BBK_ROOT)/,$(BBK_FILES))
export VERILOG_INCLUDE_DIRS = $(BBK_ROOT)/rtl
export SDC_FILE = $(BBK_ROOT)/syn/constraint.sdc

# FRONT END
export SYNTH_HDL_FRONTEND = slang

# The flow's first pass (synth -run :fine) gets no SYNTH_ARGS and runs share.
# -noshare acts only in the second coarse pass, after sharing is done.
export SYNTH_ARGS = -noabc -noshare

# HIERARCHY
# Units and repeated parts (lane ALU vectors, a port's parser, a result port)
# stay modules. The front end gives every instance a module of its own, and the
# canonicalize hook merges identical ones, so each distinct module is mapped
# once and not once for every instance. Modules below the keep size are
# flattened into their parents.
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(BBK_ROOT)/syn/merge_modules.tcl
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000
export ADDER_MAP_FILE :=
export TMPDIR = /tmp

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The RAM wrapper maps arrays over 4,096 bits onto these 1R1W register files.
# They have one timing view, so it serves both corners.
BBK_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BBK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BBK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# RESET TIMING
# The SDC leaves reset paths untimed. This hook times them once the floorplan
# is done, because placement buffers the reset tree.
export POST_FLOORPLAN_TCL = $(BBK_ROOT)/syn/time_reset.tcl

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
