-f rtl/tracker/tracker.f
rtl/ram/bbk_ram_1r1w.v
rtl/common/bbk_fifo.v
dv/sva/bbk_tracker_sva.sv
dv/unit/tracker/tb_tracker.sv
