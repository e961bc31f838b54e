-f rtl/pe/pe.f
-f rtl/tb_store/tb_store.f
-f rtl/tb_walk/tb_walk.f
-f rtl/ring/ring.f
rtl/core/msw_sbuf_wr_mux.sv
rtl/core/msw_core_evt_merge.sv
rtl/core/msw_core_ring_route.sv
rtl/core/msw_core_link_evt.sv
rtl/core/msw_core.sv
