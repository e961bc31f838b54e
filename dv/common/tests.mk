TESTS += common_ecc common_crc common_fifo common_arb common_ram common_ram_1r1w common_store_read

common_ecc.files := dv/common/common_tb.f
common_ecc.top := tb_common_ecc
common_ecc.seed := 1

common_crc.files := dv/common/common_tb.f
common_crc.top := tb_common_crc
common_crc.seed := 1

common_fifo.files := dv/common/common_tb.f
common_fifo.top := tb_common_fifo
common_fifo.seed := 1

common_arb.files := dv/common/common_tb.f
common_arb.top := tb_common_arb
common_arb.seed := 1

common_ram.files := dv/common/common_tb.f
common_ram.top := tb_common_ram
common_ram.seed := 1

common_ram_1r1w.files := dv/common/common_tb.f
common_ram_1r1w.top := tb_common_ram_1r1w
common_ram_1r1w.seed := 1

common_store_read.files := dv/common/store_tb.f
common_store_read.top := tb_common_store_read
common_store_read.seed := 1
