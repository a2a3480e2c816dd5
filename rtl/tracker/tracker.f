+incdir+rtl/tracker
rtl/tracker/bbk_slot_map.v
rtl/tracker/bbk_slot_decide.v
rtl/tracker/bbk_slot_age.v
rtl/tracker/bbk_slot_clear.v
rtl/tracker/bbk_slot_tracker.v
