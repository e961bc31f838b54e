rtl/pkg/msw_pkg.sv
rtl/if/msw_band_if.sv
rtl/common/msw_ram_sp.sv
-f dv/models/models.f
rtl/common/msw_fifo.sv
rtl/tb_walk/msw_trace_pkg.sv
+incdir+dv/segdec
rtl/tb_store/msw_tb_active.sv
rtl/tb_walk/msw_tb_deposit.sv
rtl/tb_walk/msw_tb_rec_parse.sv
rtl/tb_walk/msw_tb_rec_expand.sv
rtl/tb_walk/msw_tb_seg_active.sv
rtl/tb_walk/msw_tb_seg_dec.sv
dv/ref/msw_ref_code_pkg.sv
dv/checkers/msw_fifo_chk.sv
dv/common/msw_common_bind.sv
dv/checkers/msw_tb_seg_dec_chk.sv
dv/segdec/tb_segdec.sv
dv/segdec/tb_segdec_16.sv
dv/segdec/tb_segdec_32.sv
dv/segdec/tb_segdec_64.sv
