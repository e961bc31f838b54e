-f dv/lane/lane_core.f
dv/lane/tb_lane_core_64.sv
