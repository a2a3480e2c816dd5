[tasks]
bmc
cover

# A descriptor is decided seven or eight cycles after it is accepted, so 14
# steps hold a whole four-member round and a duplicate of one of its ranks.
# Each further step about triples the run time.
[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read -formal bbk_ram_1r1w.v bbk_fifo.v bbk_slot_admit.v bbk_slot_map.v bbk_slot_compare.v bbk_slot_decide.v bbk_slot_age.v bbk_slot_clear.v bbk_slot_flags.v bbk_slot_out.v bbk_slot_issue.v bbk_slot_store.v bbk_slot_check.v bbk_slot_tracker.v
chparam -set PORTS 1 -set JOBS 2 -set SLOTS 2 bbk_slot_tracker
hierarchy -top bbk_slot_tracker
proc
expose bbk_slot_tracker/w:is_desc bbk_slot_tracker/w:slot_reg bbk_slot_tracker/w:desc bbk_slot_tracker/w:work_kind bbk_slot_tracker/w:work_complete bbk_slot_tracker/w:decide_set_valid bbk_slot_tracker/w:valid_unused bbk_slot_tracker/w:slot_state bbk_slot_tracker/w:slot_match bbk_slot_tracker/w:decide_state bbk_slot_tracker/w:work_format bbk_slot_tracker/w:reply_valid bbk_slot_tracker/w:reply_kind bbk_slot_tracker/w:reply_format
read -formal bbk_tracker_formal.sv
hierarchy -top bbk_tracker_formal
prep -top bbk_tracker_formal

[files]
../../../rtl/bbk_ram_limit.vh
../../../rtl/bbk_defs.vh
../../../rtl/tracker/bbk_slot_state.vh
../../../rtl/tracker/bbk_slot_match.vh
../../../rtl/tracker/bbk_slot_ops.vh
../../../rtl/ram/bbk_ram_1r1w.v
../../../rtl/common/bbk_fifo.v
../../../rtl/tracker/bbk_slot_admit.v
../../../rtl/tracker/bbk_slot_map.v
../../../rtl/tracker/bbk_slot_compare.v
../../../rtl/tracker/bbk_slot_decide.v
../../../rtl/tracker/bbk_slot_age.v
../../../rtl/tracker/bbk_slot_clear.v
../../../rtl/tracker/bbk_slot_flags.v
../../../rtl/tracker/bbk_slot_out.v
../../../rtl/tracker/bbk_slot_issue.v
../../../rtl/tracker/bbk_slot_store.v
../../../rtl/tracker/bbk_slot_check.v
../../../rtl/tracker/bbk_slot_tracker.v
bbk_tracker_formal.sv
