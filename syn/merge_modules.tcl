# MERGE IDENTICAL MODULES
# read_slang --keep-hierarchy gives every instance a module of its own. Modules
# that came out identical are merged here, so each is synthesized only once.
# The design is cleared while the script runs to leave it the memory.
set elaborated $::env(RESULTS_DIR)/1_1_yosys_elaborated.rtlil
set merged $::env(RESULTS_DIR)/1_1_yosys_merged.rtlil
write_rtlil $elaborated
design -reset
exec $::env(PYTHON_EXE) [file dirname [info script]]/merge_modules.py \
  $elaborated $merged $::env(RESULTS_DIR)/1_1_yosys_instances.txt >@ stdout 2>@ stderr
read_rtlil $merged
file delete $elaborated $merged
hierarchy -check -top $::env(DESIGN_NAME)
