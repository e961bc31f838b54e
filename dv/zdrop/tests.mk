$(call msw_test,zdrop_directed,dv/zdrop/zdrop.f,tb_zdrop,+test=directed +name=zdrop_directed,1)
$(call msw_test,zdrop_directed_64,dv/zdrop/zdrop.f,tb_zdrop,+test=directed -G PES=64 +name=zdrop_directed_64,1)
$(call msw_test,zdrop_random,dv/zdrop/zdrop.f,tb_zdrop,+test=random +jobs=300 +name=zdrop_random,1)
$(call msw_test,zdrop_random_64,dv/zdrop/zdrop.f,tb_zdrop,+test=random +jobs=150 -G PES=64 +name=zdrop_random_64,2)
# the unit and its selection start from a random state, so no reset value is missed
$(call msw_test,zdrop_random_init,dv/zdrop/zdrop.f,tb_zdrop,+test=random +jobs=100 -G PES=64 +name=zdrop_random_init,3,msw_zdrop_unit)
$(call msw_test,zdrop_random_init_sel,dv/zdrop/zdrop.f,tb_zdrop,+test=random +jobs=100 +name=zdrop_random_init_sel,4,msw_zdrop_sel)
