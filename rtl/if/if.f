rtl/if/msw_axi_if.sv
rtl/if/msw_axil_if.sv
rtl/if/msw_band_if.sv
rtl/if/msw_band_rd_if.sv
rtl/if/msw_desc_if.sv
rtl/if/msw_dma_job_if.sv
rtl/if/msw_fill_if.sv
rtl/if/msw_flit_stream_if.sv
rtl/if/msw_job_if.sv
rtl/if/msw_pass_plan_if.sv
rtl/if/msw_ptr_if.sv
rtl/if/msw_sbuf_rd_if.sv
rtl/if/msw_sbuf_wr_if.sv
