dv/ref/msw_ref_pkg.sv
dv/ref/tb_ref_selftest.sv
