dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_ram_1r1w_chk.sv
dv/common/msw_common_bind.sv
dv/checkers/msw_pe_chk.sv
dv/checkers/msw_pass_ctrl_chk.sv
dv/lane/lane_bind.sv
dv/checkers/msw_tb_store_chk.sv
dv/checkers/msw_tb_walk_chk.sv
dv/checkers/msw_tb_band_chk.sv
dv/checkers/msw_ring_tx_chk.sv
dv/checkers/msw_ring_rx_chk.sv
dv/checkers/msw_ring_stop_chk.sv
dv/checkers/msw_formal_ring_router_chk.sv
dv/checkers/msw_sbuf_chk.sv
dv/checkers/msw_sbuf_bank_chk.sv
dv/checkers/msw_dma_chk.sv
dv/checkers/msw_sched_chk.sv
dv/checkers/msw_host_if_chk.sv
dv/checkers/msw_core_evt_merge_chk.sv
dv/checkers/msw_pass_result_chk.sv
dv/checkers/msw_formal_fifo_chk.sv
dv/checkers/msw_formal_rr_arb_chk.sv
dv/checkers/msw_formal_sched_chk.sv
dv/checkers/msw_formal_sbuf_chk.sv
dv/checkers/msw_formal_sbuf_wr_mux_chk.sv
