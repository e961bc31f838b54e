rtl/pkg/msw_pkg.sv
rtl/if/msw_sbuf_rd_if.sv
rtl/if/msw_sbuf_wr_if.sv
rtl/if/msw_flit_stream_if.sv
rtl/if/msw_ptr_if.sv
rtl/if/msw_band_if.sv
rtl/if/msw_band_rd_if.sv
rtl/if/msw_pass_plan_if.sv
rtl/common/msw_fifo.sv
rtl/common/msw_ram_sp.sv
rtl/common/msw_ram_1r1w.sv
rtl/pe/msw_wave_pkg.sv
rtl/pe/msw_pe.sv
rtl/pe/msw_lane_array.sv
rtl/pe/msw_row_segment_if.sv
rtl/pe/msw_row_segment.sv
rtl/pe/msw_row_source.sv
rtl/pe/msw_row_sink.sv
rtl/pe/msw_pass_load.sv
rtl/pe/msw_band_ctrl.sv
rtl/pe/msw_best_reduce.sv
rtl/pe/msw_pass_plan.sv
rtl/pe/msw_pass_read.sv
rtl/pe/msw_zdrop_sel.sv
rtl/pe/msw_zdrop_unit.sv
rtl/pe/msw_pass_zdrop.sv
rtl/pe/msw_pass_result.sv
rtl/pe/msw_pass_step.sv
rtl/pe/msw_pass_ctrl.sv
