# The changed default only reaches enq_index while no entry is free, when
# enq_valid is low. The egress scheduler reads enq_index only beside enq_valid
# (the reply RAM write, the queue push and the entry tables), so the ports are
# compared through a wrapper that drops the index without a valid enqueue.
[gold]
read_slang -D SYNTHESIS +incdir+gold/rtl gold/rtl/egress/bbk_reply_pool.v gold/dv/mutants/eqy/reply_pool_observed.v --top reply_pool_observed
prep -flatten -top reply_pool_observed

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/egress/bbk_reply_pool.v gold/dv/mutants/eqy/reply_pool_observed.v --top reply_pool_observed
prep -flatten -top reply_pool_observed

[match *]
gold-match u_pool.used_reg
gold-nomatch u_pool.*
gate-nomatch u_pool.*
gold-nomatch pool_index*
gate-nomatch pool_index*

[collect *]
group enq_*

[strategy sby]
use sby
depth 3
engine smtbmc yices
