[options]
mode prove

[engines]
abc pdr

[script]
read_slang +incdir+. bbk_ram_1r1w.v bbk_job_table.v job_table_atomic.sv --top job_table_atomic
prep -top job_table_atomic
memory_map
opt -fast

[files]
../../../rtl/bbk_defs.vh
common/bbk_frame_len.vh ../../../rtl/common/bbk_frame_len.vh
../../../rtl/ram/bbk_ram_1r1w.v
../../../rtl/control/bbk_job_table.v
../../../dv/formal/control/job_table_atomic.sv
