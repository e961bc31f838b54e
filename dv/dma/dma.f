rtl/pkg/msw_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/sbuf/sbuf.f
-f rtl/dma/dma.f
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_sbuf_chk.sv
dv/checkers/msw_dma_chk.sv
dv/common/msw_axi_mem.sv
+incdir+dv/common
dv/dma/tb_dma.sv
