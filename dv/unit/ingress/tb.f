-f rtl/common/common.f
-f rtl/ingress/ingress.f
rtl/ram/bbk_ram_1r1w.v
dv/sva/bbk_ingress_sva.sv
dv/unit/ingress/tb_ingress.sv
