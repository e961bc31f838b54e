rtl/pkg/msw_pkg.sv
rtl/if/msw_flit_stream_if.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/common/msw_rr_arb.sv
rtl/ring/msw_ring_link_tx.sv
rtl/ring/msw_ring_link_rx.sv
rtl/ring/msw_ring_link_end.sv
rtl/ring/msw_ring_router.sv
rtl/ring/msw_ring_ras.sv
rtl/ring/msw_ring_stop.sv
