rtl/common/msw_ram_sp.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_ecc_enc.sv
rtl/common/msw_ecc_dec.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/common/msw_rr_arb.sv
