-f rtl/ring/ring.f
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_ring_tx_chk.sv
dv/checkers/msw_ring_rx_chk.sv
dv/checkers/msw_ring_stop_chk.sv
dv/checkers/msw_ring_link_chk.sv
dv/checkers/msw_formal_ring_router_chk.sv
dv/checkers/msw_formal_ring_chk.sv
dv/common/msw_common_bind.sv
dv/ring/tb_ring.sv
