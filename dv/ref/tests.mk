TESTS += ref_selftest
ref_selftest.files := dv/ref/ref.f
ref_selftest.top := tb_ref_selftest
ref_selftest.args :=
ref_selftest.seed := 1
