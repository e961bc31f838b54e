-f rtl/top/top.f
dv/models/fakeram7_2048x39.sv
dv/ref/msw_ref_pkg.sv
-f dv/top/top_checkers.f
+incdir+dv/top
dv/top/msw_axil_host.sv
dv/top/msw_axi_mem.sv
dv/top/tb_top.sv
