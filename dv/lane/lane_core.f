-f rtl/pe/pe.f
dv/ref/msw_ref_pkg.sv
dv/lane/tb_lane_core.sv
