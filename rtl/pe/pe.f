rtl/pkg/msw_pkg.sv
rtl/pe/msw_wave_pkg.sv
rtl/pe/msw_pe.sv
rtl/pe/msw_lane_array.sv
