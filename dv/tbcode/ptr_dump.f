dv/ref/msw_ref_pkg.sv
dv/tbcode/tb_ptr_dump.sv
