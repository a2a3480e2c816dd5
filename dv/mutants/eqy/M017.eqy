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

# One partition for the control logic and one for each field of the table. By
# bits the table gives about 7,000 partitions, and each costs a solver start.
[collect *]
group accept,any_free,bank_index.*,clk,close*,complete*,direct*,exact*,find_entry.*,form_*,free_*,issue_*,item_later,join_*,newest_reg,open*,rst,s_*,sc_match,started*,valid*,w_*,win_index,window_reg
group addr*
group token*
group record*
group cnt*
group older*
group dep*
group sc,sc_reg*
group rec,rec_reg*
group job*
group kind*
group ports*
group mode*
group lines*
group left*
group tail*
group pref*
group scale*
group elem_type,type_reg*

[strategy sby]
use sby
depth 2
engine smtbmc yices
