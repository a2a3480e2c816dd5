# free_index keeps its default only when every group entry is valid. Then
# s_work_ready is low, so open_new is low and no table write reads free_index.
# Every register of the group table is matched by name, so the proof needs no
# invariant.
[gold]
read_slang -D SYNTHESIS +incdir+gold/rtl gold/rtl/accumulator/bbk_acc_groups.v --top bbk_acc_groups
prep -flatten -top bbk_acc_groups
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/accumulator/bbk_acc_groups.v --top bbk_acc_groups
prep -flatten -top bbk_acc_groups
memory_map
opt_clean

# One partition, because the table has about 7,000 and each costs a solver start.
[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
