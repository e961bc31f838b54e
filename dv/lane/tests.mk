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

TESTS += lane_core_directed
lane_core_directed.files := dv/lane/lane_core.f
lane_core_directed.top := tb_lane_core
lane_core_directed.args := +test=core_directed
lane_core_directed.seed := 1

TESTS += lane_core_abort
lane_core_abort.files := dv/lane/lane_core.f
lane_core_abort.top := tb_lane_core
lane_core_abort.args := +test=core_abort
lane_core_abort.seed := 1

TESTS += lane_core_late_target
lane_core_late_target.files := dv/lane/lane_core.f
lane_core_late_target.top := tb_lane_core
lane_core_late_target.args := +test=core_late_target
lane_core_late_target.seed := 2

TESTS += lane_core_restart
lane_core_restart.files := dv/lane/lane_core.f
lane_core_restart.top := tb_lane_core
lane_core_restart.args := +test=core_restart
lane_core_restart.seed := 1

TESTS += lane_core_score_only
lane_core_score_only.files := dv/lane/lane_core.f
lane_core_score_only.top := tb_lane_core
lane_core_score_only.args := +test=core_score_only
lane_core_score_only.seed := 1

TESTS += lane_core_overflow
lane_core_overflow.files := dv/lane/lane_core.f
lane_core_overflow.top := tb_lane_core
lane_core_overflow.args := +test=core_overflow
lane_core_overflow.seed := 1

TESTS += lane_core_poison
lane_core_poison.files := dv/lane/lane_core.f
lane_core_poison.top := tb_lane_core
lane_core_poison.args := +test=core_poison
lane_core_poison.seed := 1

TESTS += lane_core_rate
lane_core_rate.files := dv/lane/lane_core.f
lane_core_rate.top := tb_lane_core
lane_core_rate.args := +test=core_rate
lane_core_rate.seed := 1

TESTS += lane_core1_64
lane_core1_64.files := dv/lane/lane_core_64.f
lane_core1_64.top := tb_lane_core_64
lane_core1_64.args := +test=core1
lane_core1_64.seed := 4

TESTS += lane_core2_64
lane_core2_64.files := dv/lane/lane_core_64.f
lane_core2_64.top := tb_lane_core_64
lane_core2_64.args := +test=core2
lane_core2_64.seed := 5

TESTS += lane_random_32
lane_random_32.files := dv/lane/lane.f
lane_random_32.top := tb_lane
lane_random_32.args := +test=random +pes=32 +stall=250
lane_random_32.seed := 6

TESTS += lane_core2_32
lane_core2_32.files := dv/lane/lane_core_32.f
lane_core2_32.top := tb_lane_core_32
lane_core2_32.args := +test=core2
lane_core2_32.seed := 7

TESTS += lane_core_reset
lane_core_reset.files := dv/lane/lane_core.f
lane_core_reset.top := tb_lane_core
lane_core_reset.args := +test=core_reset
lane_core_reset.seed := 1

TESTS += lane_core16
lane_core16.files := dv/lane/lane_core_16.f
lane_core16.top := tb_lane_core_16
lane_core16.args := +test=core16
lane_core16.seed := 8

TESTS += lane_core_rate16
lane_core_rate16.files := dv/lane/lane_core_16.f
lane_core_rate16.top := tb_lane_core_16
lane_core_rate16.args := +test=core_rate
lane_core_rate16.seed := 8

TESTS += lane_core_directed_64
lane_core_directed_64.files := dv/lane/lane_core_64.f
lane_core_directed_64.top := tb_lane_core_64
lane_core_directed_64.args := +test=core_directed
lane_core_directed_64.seed := 1

TESTS += lane_core_boundary
lane_core_boundary.files := dv/lane/lane_core.f
lane_core_boundary.top := tb_lane_core
lane_core_boundary.args := +test=core_boundary
lane_core_boundary.seed := 1

TESTS += lane_late_start
lane_late_start.files := dv/lane/lane.f
lane_late_start.top := tb_lane
lane_late_start.args := +test=late_start +pes=16 +stall=300
lane_late_start.seed := 1

TESTS += lane_core_unwritten lane_core_unwritten_64
lane_core_unwritten.files := dv/lane/lane_core.f
lane_core_unwritten.top := tb_lane_core
lane_core_unwritten.args := +test=core_unwritten
lane_core_unwritten.seed := 1
lane_core_unwritten_64.files := dv/lane/lane_core_64.f
lane_core_unwritten_64.top := tb_lane_core_64
lane_core_unwritten_64.args := +test=core_unwritten
lane_core_unwritten_64.seed := 2
