+incdir+rtl
rtl/common/bbk_fifo.v
rtl/ram/bbk_ram_1r1w.v
-f rtl/control/control.f
dv/sva/bbk_control_sva.sv
dv/unit/control/tb_control.sv
