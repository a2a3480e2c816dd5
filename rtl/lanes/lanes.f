+incdir+rtl
rtl/lanes/bbk_fp32_add.v
rtl/lanes/bbk_lane_alu.v
rtl/lanes/bbk_lane_alu_vec.v
rtl/lanes/bbk_cvt_in.v
rtl/lanes/bbk_cvt_in_line.v
rtl/lanes/bbk_cvt_out.v
rtl/lanes/bbk_cvt_out_line.v
