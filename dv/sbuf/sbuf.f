rtl/pkg/msw_pkg.sv
rtl/if/msw_sbuf_rd_if.sv
rtl/if/msw_sbuf_wr_if.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/sbuf/sbuf.f
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_sbuf_chk.sv
dv/checkers/msw_sbuf_bank_chk.sv
dv/checkers/msw_formal_fifo_chk.sv
dv/checkers/msw_formal_rr_arb_chk.sv
dv/checkers/msw_formal_sbuf_chk.sv
+incdir+dv/common
dv/sbuf/tb_sbuf.sv
