[tasks]
forward
drain
cover

[options]
forward: mode bmc
forward: depth 30
drain: mode prove
cover: mode cover
cover: depth 24

[engines]
forward: abc bmc3
drain: abc pdr
cover: smtbmc bitwuzla

[script]
forward: read_slang -D FORMAL -I rtl -I rtl/accumulator --top bbk_acc_bank_formal rtl/lanes/bbk_fp32_add.v rtl/lanes/bbk_lane_alu.v rtl/lanes/bbk_lane_alu_vec.v rtl/ram/bbk_ram_1r1w.v rtl/accumulator/bbk_acc_secded_enc.v rtl/accumulator/bbk_acc_secded_fix.v rtl/accumulator/bbk_acc_bank.v dv/formal/accumulator/bbk_acc_bank_formal.sv
cover: read_slang -D FORMAL -D COVER -I rtl -I rtl/accumulator --top bbk_acc_bank_formal rtl/lanes/bbk_fp32_add.v rtl/lanes/bbk_lane_alu.v rtl/lanes/bbk_lane_alu_vec.v rtl/ram/bbk_ram_1r1w.v rtl/accumulator/bbk_acc_secded_enc.v rtl/accumulator/bbk_acc_secded_fix.v rtl/accumulator/bbk_acc_bank.v dv/formal/accumulator/bbk_acc_bank_formal.sv
drain: read_slang -D FORMAL -D DRAIN_ONLY -I rtl -I rtl/accumulator --top bbk_acc_bank_formal rtl/lanes/bbk_fp32_add.v rtl/lanes/bbk_lane_alu.v rtl/lanes/bbk_lane_alu_vec.v rtl/ram/bbk_ram_1r1w.v rtl/accumulator/bbk_acc_secded_enc.v rtl/accumulator/bbk_acc_secded_fix.v rtl/accumulator/bbk_acc_bank.v dv/formal/accumulator/bbk_acc_bank_formal.sv
prep -top bbk_acc_bank_formal

[files]
rtl/bbk_defs.vh ../../../rtl/bbk_defs.vh
rtl/accumulator/bbk_acc_hsiao.vh ../../../rtl/accumulator/bbk_acc_hsiao.vh
rtl/lanes/bbk_fp32_add.v ../../../rtl/lanes/bbk_fp32_add.v
rtl/lanes/bbk_lane_alu.v ../../../rtl/lanes/bbk_lane_alu.v
rtl/lanes/bbk_lane_alu_vec.v ../../../rtl/lanes/bbk_lane_alu_vec.v
rtl/ram/bbk_ram_1r1w.v ../../../rtl/ram/bbk_ram_1r1w.v
rtl/accumulator/bbk_acc_secded_enc.v ../../../rtl/accumulator/bbk_acc_secded_enc.v
rtl/accumulator/bbk_acc_secded_fix.v ../../../rtl/accumulator/bbk_acc_secded_fix.v
rtl/accumulator/bbk_acc_bank.v ../../../rtl/accumulator/bbk_acc_bank.v
dv/formal/accumulator/bbk_acc_bank_formal.sv bbk_acc_bank_formal.sv
