rtl/pkg/msw_pkg.sv
rtl/if/msw_ptr_if.sv
rtl/if/msw_band_if.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_store/msw_tb_active.sv
rtl/tb_store/msw_tb_enc.sv
rtl/tb_store/msw_tb_rec.sv
rtl/tb_store/msw_tb_pack.sv
rtl/tb_store/msw_tb_lost.sv
rtl/tb_store/msw_tb_store.sv
dv/common/tb_common_store_read.sv
