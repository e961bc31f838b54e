TESTS += walk_one_core
walk_one_core.files := dv/walk/walk.f
walk_one_core.top := tb_walk
walk_one_core.args := +test=one_core +jobs=30 +stall=10
walk_one_core.seed := 1

TESTS += walk_group2
walk_group2.files := dv/walk/walk.f
walk_group2.top := tb_walk
walk_group2.args := +test=group2 +jobs=15
walk_group2.seed := 2

TESTS += walk_group4
walk_group4.files := dv/walk/walk.f
walk_group4.top := tb_walk
walk_group4.args := +test=group4 +jobs=12
walk_group4.seed := 3

TESTS += walk_rate
walk_rate.files := dv/walk/walk.f
walk_rate.top := tb_walk
walk_rate.args := +test=rate -G PES=64
walk_rate.seed := 1

TESTS += walk_rate_16
walk_rate_16.files := dv/walk/walk.f
walk_rate_16.top := tb_walk
walk_rate_16.args := +test=rate +name=walk_rate_16
walk_rate_16.seed := 1

# passes of 16 rows change block region every 16 moves, faster than one fetch pipeline refills
KNOWN_ISSUES += walk_rate_16
