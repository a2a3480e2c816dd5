[tasks]
depth1
depth2
depth3
depth4
depth5
depth8

# Unbounded proofs at depths of one to five and eight, so that powers of two
# and depths whose pointers wrap before the counter does are both taken.
# Entries are two bits wide, three at depth 8.
[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=1 -G COUNT_W=2
depth2: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=2 -G COUNT_W=2
depth3: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=3 -G COUNT_W=2
depth4: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=4 -G COUNT_W=3
depth5: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=5 -G COUNT_W=3
depth8: read_slang bbk_ram_1r1w.v bbk_fifo.v fifo_forms.sv fifo_equiv.sv --top fifo_equiv -G DEPTH=8 -G COUNT_W=4 -G WIDTH=3
prep -top fifo_equiv
memory_map
opt -fast

[files]
../../../rtl/bbk_ram_limit.vh
../../../rtl/ram/bbk_ram_1r1w.v
../../../rtl/common/bbk_fifo.v
../../unit/fifo/fifo_forms.sv
fifo_equiv.sv
