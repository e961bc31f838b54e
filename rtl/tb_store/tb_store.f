rtl/pkg/msw_pkg.sv
rtl/if/msw_ptr_if.sv
rtl/if/msw_band_if.sv
rtl/common/msw_ram_sp.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_fifo.sv
rtl/common/msw_ecc_enc.sv
rtl/common/msw_ecc_dec.sv
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_store/msw_tb_active.sv
rtl/tb_store/msw_tb_enc.sv
rtl/tb_store/msw_tb_rec.sv
rtl/tb_store/msw_tb_pack.sv
rtl/tb_store/msw_tb_lost.sv
rtl/tb_store/msw_tb_store.sv
