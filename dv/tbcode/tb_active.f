rtl/pkg/msw_pkg.sv
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_store/msw_tb_active.sv
dv/ref/msw_ref_code_pkg.sv
dv/tbcode/tb_tb_active.sv
dv/tbcode/tb_tb_active_16.sv
