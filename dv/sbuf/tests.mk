TESTS += sbuf_random
sbuf_random.files := dv/sbuf/sbuf.f
sbuf_random.top := tb_sbuf
sbuf_random.args := +test=random
sbuf_random.seed := 1

TESTS += sbuf_conflict
sbuf_conflict.files := dv/sbuf/sbuf.f
sbuf_conflict.top := tb_sbuf
sbuf_conflict.args := +test=conflict
sbuf_conflict.seed := 2

TESTS += sbuf_spill
sbuf_spill.files := dv/sbuf/sbuf.f
sbuf_spill.top := tb_sbuf
sbuf_spill.args := +test=spill
sbuf_spill.seed := 3

TESTS += sbuf_ecc
sbuf_ecc.files := dv/sbuf/sbuf.f
sbuf_ecc.top := tb_sbuf
sbuf_ecc.args := +test=ecc
sbuf_ecc.seed := 4

TESTS += sbuf_scrub
sbuf_scrub.files := dv/sbuf/sbuf.f
sbuf_scrub.top := tb_sbuf
sbuf_scrub.args := +test=scrub
sbuf_scrub.seed := 5

TESTS += sbuf_fill
sbuf_fill.files := dv/sbuf/sbuf.f
sbuf_fill.top := tb_sbuf
sbuf_fill.args := +test=fill
sbuf_fill.seed := 6
sbuf_fill.random_init := msw_sbuf
