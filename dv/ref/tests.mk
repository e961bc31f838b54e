TESTS += ref_selftest
ref_selftest.files := dv/ref/ref.f
ref_selftest.top := tb_ref_selftest
ref_selftest.args :=
ref_selftest.seed := 1

TESTS += ref_code_selftest
ref_code_selftest.files := dv/ref/ref.f
ref_code_selftest.top := tb_ref_code_selftest
ref_code_selftest.args :=
ref_code_selftest.seed := 1
