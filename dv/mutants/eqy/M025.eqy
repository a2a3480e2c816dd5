# The controller runs at JOBS = 4. Every job has the same registers and logic,
# and a job's end register is read only for that job, so four jobs show every
# case that 64 do, and the full size does not finish within the runner's limit.
#
# Both designs start from the state that one reset cycle leaves (sim -w), so
# the reset value of end_reg is their only difference. Registers without a
# reset start at zero in both. end_reg is read only by the overlap check of a
# job that is not free and by the release of a job in teardown or with expired
# pending slots, and each of these follows a commit of the job, which writes
# end_reg.
#
# Every register is matched except end_reg and the ones that tie a job's state
# to its commits: the job states, the command state, job and teardown flag,
# the teardown and pending flags, and the release state, job and span index.
# Those stay inside each partition, so the partitions of hit_reg and of the
# release spans, the only ones that read end_reg, hold the whole argument and
# PDR finds the invariant. The wrapper's register hides the outputs only in
# reset cycles.
[gold]
read_slang -D SYNTHESIS +incdir+gold/rtl gold/rtl/control/bbk_reconfig_release.v gold/rtl/control/bbk_reconfig.v gold/dv/mutants/eqy/reconfig_observed.v --top reconfig_observed -G JOBS=4
prep -flatten -top reconfig_observed
memory_map
opt_clean
sim -clock clk -reset rst -rstlen 1 -n 1 -w
setundef -zero -init

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/control/bbk_reconfig_release.v rtl/control/bbk_reconfig.v gold/dv/mutants/eqy/reconfig_observed.v --top reconfig_observed -G JOBS=4
prep -flatten -top reconfig_observed
memory_map
opt_clean
sim -clock clk -reset rst -rstlen 1 -n 1 -w
setundef -zero -init

[match *]
gold-nomatch u_reconfig.end_reg*
gold-nomatch u_reconfig.commit_entry_reg
gold-nomatch u_reconfig.old_end
gold-nomatch u_reconfig.state_reg*
gold-nomatch u_reconfig.cstate_reg
gold-nomatch u_reconfig.job_reg
gold-nomatch u_reconfig.cmd_state_reg
gold-nomatch u_reconfig.down_reg
gold-nomatch u_reconfig.pend_valid_reg
gold-nomatch u_reconfig.pend_expired_reg
gold-nomatch u_reconfig.u_release.bstate_reg
gold-nomatch u_reconfig.u_release.bjob_reg
gold-nomatch u_reconfig.u_release.span_reg
gold-match u_reconfig.*_reg*
gold-match u_reconfig.old_*
gold-match u_reconfig.u_release.*_reg*
gold-match observed
gold-nomatch *

# Fewer partitions, because each costs a solver start.
[collect *]
group observed
group u_reconfig.pend_*
group u_reconfig.byte_count_reg*
group u_reconfig.base_reg*
group u_reconfig.old_*

[partition *]
merge u_reconfig.u_release.span_*

[strategy pdr]
use sby
xprop off
depth 10
engine abc pdr
