[tasks]
bounds
counts

[options]
mode prove

[engines]
abc pdr

[script]
bounds: read_slang +incdir+. bbk_ram_1r1w.v bbk_csr_count_bank.v count_bank_bulk.sv --top count_bank_bulk
counts: read_slang -D COUNTS +incdir+. bbk_ram_1r1w.v bbk_csr_count_bank.v count_bank_bulk.sv --top count_bank_bulk
prep -top count_bank_bulk
memory_map
opt -fast

[files]
../../../rtl/ram/bbk_ram_1r1w.v
../../../rtl/control/bbk_csr_count_bank.v
../../../dv/formal/control/count_bank_bulk.sv
