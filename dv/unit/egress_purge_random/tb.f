+incdir+rtl
-f rtl/lanes/lanes.f
rtl/ram/bbk_ram_1r1w.v
rtl/common/bbk_fifo.v
-f rtl/egress/egress.f
dv/sva/bbk_egress_sva.sv
dv/sva/bbk_egress_sched_sva.sv
dv/sva/bbk_result_port_sva.sv
dv/unit/egress_drr/tb_egress_drr.sv
dv/unit/egress_purge_random/tb_egress_purge_random.sv
