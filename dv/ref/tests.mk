$(call msw_test,ref_selftest,dv/ref/ref.f,tb_ref_selftest,,1)
$(call msw_test,ref_code_selftest,dv/ref/ref.f,tb_ref_code_selftest,,1)
