rtl/pkg/msw_pkg.sv
rtl/common/msw_ram_sp.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_ecc_enc.sv
rtl/common/msw_ecc_dec.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/common/msw_rr_arb.sv

-f dv/models/models.f
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_ram_1r1w_chk.sv
dv/common/msw_common_bind.sv
dv/checkers/msw_formal_fifo_chk.sv
dv/checkers/msw_formal_rr_arb_chk.sv
dv/common/tb_common_ecc.sv
dv/common/tb_common_crc.sv
dv/common/tb_common_fifo_case.sv
dv/common/tb_common_fifo.sv
dv/common/tb_common_arb.sv
dv/common/tb_common_ram_case.sv
dv/common/tb_common_ram_1r1w_case.sv
dv/common/tb_common_ram.sv
dv/common/tb_common_ram_1r1w.sv
