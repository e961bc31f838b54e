rtl/pkg/msw_pkg.sv
rtl/if/msw_ptr_if.sv
rtl/if/msw_flit_stream_if.sv
rtl/if/msw_sbuf_wr_if.sv
rtl/if/msw_band_if.sv
rtl/if/msw_band_rd_if.sv
rtl/common/msw_ram_sp.sv
rtl/common/msw_ecc_enc.sv
rtl/common/msw_ecc_dec.sv
rtl/common/msw_fifo.sv
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_store/msw_tb_active.sv
rtl/tb_store/msw_tb_enc.sv
rtl/tb_store/msw_tb_rec.sv
rtl/tb_store/msw_tb_pack.sv
rtl/tb_store/msw_tb_lost.sv
rtl/tb_store/msw_tb_store.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_rr_arb.sv
-f dv/models/models.f
rtl/tb_walk/msw_tb_seg_active.sv
rtl/tb_walk/msw_tb_deposit.sv
rtl/tb_walk/msw_tb_rec_parse.sv
rtl/tb_walk/msw_tb_rec_expand.sv
rtl/tb_walk/msw_tb_seg_dec.sv
rtl/tb_walk/msw_tb_want.sv
rtl/tb_walk/msw_tb_seg_table.sv
rtl/tb_walk/msw_tb_fetch.sv
rtl/tb_walk/msw_tb_path.sv
rtl/tb_walk/msw_tb_stage.sv
rtl/tb_walk/msw_tb_offsets.sv
rtl/tb_walk/msw_tb_walk.sv
dv/ref/msw_ref_pkg.sv
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_tb_store_chk.sv
dv/checkers/msw_tb_walk_chk.sv
dv/checkers/msw_tb_seg_dec_chk.sv
dv/checkers/msw_ram_1r1w_chk.sv
dv/common/msw_common_bind.sv
+incdir+dv/walk
dv/walk/tb_walk.sv
dv/walk/tb_walk_64.sv
