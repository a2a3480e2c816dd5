+incdir+rtl/tracker
rtl/tracker/bbk_slot_admit.v
rtl/tracker/bbk_slot_map.v
rtl/tracker/bbk_slot_compare.v
rtl/tracker/bbk_slot_decide.v
rtl/tracker/bbk_slot_age.v
rtl/tracker/bbk_slot_clear.v
rtl/tracker/bbk_slot_flags.v
rtl/tracker/bbk_slot_out.v
rtl/tracker/bbk_slot_issue.v
rtl/tracker/bbk_slot_store.v
rtl/tracker/bbk_slot_check.v
rtl/tracker/bbk_slot_tracker.v
