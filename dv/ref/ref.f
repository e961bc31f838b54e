dv/ref/msw_ref_pkg.sv
dv/ref/msw_ref_code_pkg.sv
dv/ref/tb_ref_selftest.sv
dv/ref/tb_ref_code_selftest.sv
