# Both designs start from the state that one reset cycle leaves (sim -w), so
# the reset value of end_reg is their only difference. Registers without a
# reset start at zero in both, standing for any value that they share, because
# eqy would otherwise give them separate values in the two designs. A job's
# end_reg is read only while the job is live, in teardown or holding departing
# slots, and each of these follows a commit of the job, which writes end_reg.
# The registers without a reset and the registered outputs are matched, no
# other net is, and the PDR engine has to find the invariant. The wrapper's
# register hides the outputs only in reset cycles.
[gold]
read_slang -D SYNTHESIS +incdir+gold/rtl gold/rtl/control/bbk_reconfig_release.v gold/rtl/control/bbk_reconfig.v gold/dv/mutants/eqy/reconfig_observed.v --top reconfig_observed
prep -flatten -top reconfig_observed
memory_map
opt_clean
sim -clock clk -reset rst -rstlen 1 -n 1 -w
setundef -zero -init

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/control/bbk_reconfig_release.v rtl/control/bbk_reconfig.v gold/dv/mutants/eqy/reconfig_observed.v --top reconfig_observed
prep -flatten -top reconfig_observed
memory_map
opt_clean
sim -clock clk -reset rst -rstlen 1 -n 1 -w
setundef -zero -init

[match *]
gold-match u_reconfig.entry_reg
gold-match u_reconfig.tpl_reg
gold-match u_reconfig.old_base
gold-match u_reconfig.old_range
gold-match u_reconfig.old_recip
gold-match u_reconfig.old_epoch
gold-match u_reconfig.config_bad_reg
gold-match u_reconfig.hit_reg
gold-match u_reconfig.overlap_reg
gold-match u_reconfig.byte_count_reg*
gold-match u_reconfig.nmembers_reg
gold-match observed
gold-nomatch *

[collect *]
group observed

[strategy pdr]
use sby
xprop off
depth 10
engine abc pdr
