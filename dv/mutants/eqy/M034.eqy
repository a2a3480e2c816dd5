# Every bit of the template image lies under a field of the shadow entry, so
# the default value under them never reaches cmd_tpl. Only cmd_tpl is compared,
# and the register file's other outputs are left out of the interface.
[gold]
read_slang -D SYNTHESIS +incdir+gold/rtl gold/rtl/control/bbk_csr_regs.v gold/rtl/common/bbk_fifo.v --top bbk_csr_regs
prep -flatten -top bbk_csr_regs
memory_map
delete -output o:* w:cmd_tpl %d
opt_clean -purge

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/control/bbk_csr_regs.v rtl/common/bbk_fifo.v --top bbk_csr_regs
prep -flatten -top bbk_csr_regs
memory_map
delete -output o:* w:cmd_tpl %d
opt_clean -purge

[strategy sby]
use sby
depth 2
engine smtbmc yices
