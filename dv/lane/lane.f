rtl/pkg/msw_pkg.sv
rtl/pe/msw_wave_pkg.sv
rtl/pe/msw_pe.sv
rtl/pe/msw_lane_array.sv
dv/ref/msw_ref_pkg.sv
dv/lane/lane_harness.sv
dv/lane/tb_lane.sv
