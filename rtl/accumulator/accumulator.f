+incdir+rtl/accumulator
rtl/accumulator/bbk_acc_secded_enc.v
rtl/accumulator/bbk_acc_secded_fix.v
rtl/accumulator/bbk_acc_bank.v
rtl/accumulator/bbk_acc_tree_slice.v
rtl/accumulator/bbk_acc_tree.v
rtl/accumulator/bbk_acc_groups.v
rtl/accumulator/bbk_acc_plan.v
rtl/accumulator/bbk_acc_issue.v
rtl/accumulator/bbk_acc_fields.v
rtl/accumulator/bbk_acc_route.v
rtl/accumulator/bbk_acc_sched.v
rtl/accumulator/bbk_acc_free.v
rtl/accumulator/bbk_acc_payload.v
rtl/accumulator/bbk_acc_flags.v
rtl/accumulator/bbk_acc_done.v
rtl/accumulator/bbk_accumulator.v
