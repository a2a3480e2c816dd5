+incdir+rtl
+incdir+rtl/accumulator
rtl/lint.vlt
-f rtl/common/common.f
-f rtl/lanes/lanes.f
rtl/ram/bbk_ram_1r1w.v
-f rtl/accumulator/accumulator.f
dv/sva/bbk_acc_bank_sva.sv
dv/sva/bbk_acc_issue_sva.sv
dv/sva/bbk_acc_done_sva.sv
dv/unit/accumulator/tb_accumulator.sv
dv/unit/accumulator/tb_accumulator_ref.c
