rtl/dma/msw_dma_ids.sv
rtl/dma/msw_dma_write_ids.sv
rtl/dma/msw_dma_desc.sv
rtl/dma/msw_dma_fetch.sv
rtl/dma/msw_dma_cigar.sv
rtl/dma/msw_dma_cpl.sv
rtl/dma/msw_dma.sv
