TESTS += dma_desc
dma_desc.files := dv/dma/dma.f
dma_desc.top := tb_dma
dma_desc.args := +test=desc
dma_desc.seed := 1

TESTS += dma_desc_preloaded
dma_desc_preloaded.files := dv/dma/dma.f
dma_desc_preloaded.top := tb_dma
dma_desc_preloaded.args := +test=desc_preloaded
dma_desc_preloaded.seed := 10

TESTS += dma_fetch
dma_fetch.files := dv/dma/dma.f
dma_fetch.top := tb_dma
dma_fetch.args := +test=fetch
dma_fetch.seed := 2

TESTS += dma_fetch_error
dma_fetch_error.files := dv/dma/dma.f
dma_fetch_error.top := tb_dma
dma_fetch_error.args := +test=fetch_error
dma_fetch_error.seed := 3

TESTS += dma_fetch_busy
dma_fetch_busy.files := dv/dma/dma.f
dma_fetch_busy.top := tb_dma
dma_fetch_busy.args := +test=fetch_busy
dma_fetch_busy.seed := 2

TESTS += dma_cigar
dma_cigar.files := dv/dma/dma.f
dma_cigar.top := tb_dma
dma_cigar.args := +test=cigar
dma_cigar.seed := 4

TESTS += dma_cpl
dma_cpl.files := dv/dma/dma.f
dma_cpl.top := tb_dma
dma_cpl.args := +test=cpl
dma_cpl.seed := 5

TESTS += dma_cigar_error
dma_cigar_error.files := dv/dma/dma.f
dma_cigar_error.top := tb_dma
dma_cigar_error.args := +test=cigar_error
dma_cigar_error.seed := 6

TESTS += dma_stop
dma_stop.files := dv/dma/dma.f
dma_stop.top := tb_dma
dma_stop.args := +test=stop
dma_stop.seed := 7

TESTS += dma_stop_open
dma_stop_open.files := dv/dma/dma.f
dma_stop_open.top := tb_dma
dma_stop_open.args := +test=stop_open
dma_stop_open.seed := 8

TESTS += dma_fetch_crowded
dma_fetch_crowded.files := dv/dma/dma.f
dma_fetch_crowded.top := tb_dma
dma_fetch_crowded.args := +test=fetch_crowded
dma_fetch_crowded.seed := 9
