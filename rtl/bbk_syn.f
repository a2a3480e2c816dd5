-f rtl/bbk_rtl.f
rtl/ram/syn/bbk_ram_1r1w.v
