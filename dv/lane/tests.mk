TESTS += lane_random
lane_random.files := dv/lane/lane.f
lane_random.top := tb_lane
lane_random.args := +test=random +pes=16 +stall=300
lane_random.seed := 1

TESTS += lane_random_64
lane_random_64.files := dv/lane/lane.f
lane_random_64.top := tb_lane
lane_random_64.args := +test=random +pes=64 +stall=200
lane_random_64.seed := 2

TESTS += lane_directed
lane_directed.files := dv/lane/lane.f
lane_directed.top := tb_lane
lane_directed.args := +test=directed +pes=16 +stall=300
lane_directed.seed := 1

TESTS += lane_directed_64
lane_directed_64.files := dv/lane/lane.f
lane_directed_64.top := tb_lane
lane_directed_64.args := +test=directed +pes=64 +stall=100
lane_directed_64.seed := 3

TESTS += lane_core1
lane_core1.files := dv/lane/lane_core.f
lane_core1.top := tb_lane_core
lane_core1.args := +test=core1
lane_core1.seed := 1

TESTS += lane_core2
lane_core2.files := dv/lane/lane_core.f
lane_core2.top := tb_lane_core
lane_core2.args := +test=core2
lane_core2.seed := 2

TESTS += lane_core4
lane_core4.files := dv/lane/lane_core.f
lane_core4.top := tb_lane_core
lane_core4.args := +test=core4
lane_core4.seed := 3
