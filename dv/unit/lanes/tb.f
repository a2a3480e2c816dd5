-f rtl/lanes/lanes.f
dv/sva/bbk_lane_alu_sva.sv
dv/unit/lanes/tb_lanes.sv
