+incdir+rtl
rtl/lint.vlt
rtl/ram/bbk_ram_1r1w.v
-f rtl/common/common.f
dv/sva/bbk_fifo_sva.sv
dv/unit/fifo/fifo_forms.sv
dv/unit/fifo/tb_fifo_pair.sv
dv/unit/fifo/tb_fifo.sv
