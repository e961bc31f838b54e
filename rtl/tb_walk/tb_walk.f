rtl/pkg/msw_pkg.sv
rtl/if/msw_flit_stream_if.sv
rtl/if/msw_sbuf_wr_if.sv
rtl/if/msw_band_if.sv
rtl/if/msw_band_rd_if.sv
rtl/common/msw_fifo.sv
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_walk/msw_tb_want.sv
rtl/tb_walk/msw_tb_seg_table.sv
rtl/tb_walk/msw_tb_fetch.sv
rtl/tb_walk/msw_tb_path.sv
rtl/tb_walk/msw_tb_stage.sv
rtl/tb_walk/msw_tb_offsets.sv
rtl/tb_walk/msw_tb_walk.sv
rtl/tb_store/msw_tb_active.sv
rtl/tb_walk/msw_tb_seg_active.sv
rtl/tb_walk/msw_tb_deposit.sv
rtl/tb_walk/msw_tb_rec_parse.sv
rtl/tb_walk/msw_tb_rec_expand.sv
rtl/tb_walk/msw_tb_seg_dec.sv
