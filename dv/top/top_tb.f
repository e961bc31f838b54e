-f rtl/top/top.f
-f dv/models/models.f
dv/ref/msw_ref_pkg.sv
-f dv/top/top_checkers.f
+incdir+dv/top
+incdir+dv/common
+incdir+dv/ref
dv/common/msw_axil_host.sv
dv/common/msw_axi_mem.sv
dv/top/tb_top.sv
