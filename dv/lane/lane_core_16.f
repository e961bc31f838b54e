-f dv/lane/lane_core.f
dv/lane/tb_lane_core_16.sv
