-f rtl/bbk_rtl.f
rtl/ram/bbk_ram_1r1w.v
