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

TESTS += walk_gaps
walk_gaps.files := dv/walk/walk.f
walk_gaps.top := tb_walk
walk_gaps.args := +test=gaps
walk_gaps.seed := 9

TESTS += walk_flip1
walk_flip1.files := dv/walk/walk.f
walk_flip1.top := tb_walk
walk_flip1.args := +test=flip1 +jobs=15
walk_flip1.seed := 4

TESTS += walk_flip2
walk_flip2.files := dv/walk/walk.f
walk_flip2.top := tb_walk
walk_flip2.args := +test=flip2 +jobs=15
walk_flip2.seed := 5

TESTS += walk_narrow
walk_narrow.files := dv/walk/walk.f
walk_narrow.top := tb_walk
walk_narrow.args := +test=narrow +jobs=20 -G PES=64 +name=walk_narrow
walk_narrow.seed := 20

TESTS += walk_flip_index
walk_flip_index.files := dv/walk/walk.f
walk_flip_index.top := tb_walk
walk_flip_index.args := +test=flip_index +jobs=10
walk_flip_index.seed := 19

TESTS += walk_abort
walk_abort.files := dv/walk/walk.f
walk_abort.top := tb_walk
walk_abort.args := +test=abort +jobs=10
walk_abort.seed := 6

TESTS += walk_overflow
walk_overflow.files := dv/walk/walk.f
walk_overflow.top := tb_walk
walk_overflow.args := +test=overflow
walk_overflow.seed := 7

TESTS += walk_index_full
walk_index_full.files := dv/walk/walk.f
walk_index_full.top := tb_walk
walk_index_full.args := +test=index_full
walk_index_full.seed := 8

TESTS += walk_one_core_64
walk_one_core_64.files := dv/walk/walk.f
walk_one_core_64.top := tb_walk
walk_one_core_64.args := +test=one_core +jobs=12 -G PES=64 +name=walk_one_core_64
walk_one_core_64.seed := 10

TESTS += walk_ring
walk_ring.files := dv/walk/walk.f
walk_ring.top := tb_walk
walk_ring.args := +test=ring +jobs=12
walk_ring.seed := 11

TESTS += walk_stale
walk_stale.files := dv/walk/walk.f
walk_stale.top := tb_walk
walk_stale.args := +test=stale
walk_stale.seed := 12

TESTS += walk_rate_32
walk_rate_32.files := dv/walk/walk.f
walk_rate_32.top := tb_walk
walk_rate_32.args := +test=rate -G PES=32 +name=walk_rate_32
walk_rate_32.seed := 1

# narrower store words limit the rate, which is printed without a threshold
TESTS += walk_rate_64k
walk_rate_64k.files := dv/walk/walk.f
walk_rate_64k.top := tb_walk_64
walk_rate_64k.args := +test=rate +no_threshold -G TB_STORE_KIB=64 +name=walk_rate_64k
walk_rate_64k.seed := 1

TESTS += walk_rate_32k
walk_rate_32k.files := dv/walk/walk.f
walk_rate_32k.top := tb_walk_64
walk_rate_32k.args := +test=rate +no_threshold -G TB_STORE_KIB=32 +name=walk_rate_32k
walk_rate_32k.seed := 1

TESTS += walk_raw_32k
walk_raw_32k.files := dv/walk/walk.f
walk_raw_32k.top := tb_walk_64
walk_raw_32k.args := +test=raw +jobs=4 +stall=65 -G TB_STORE_KIB=32 +name=walk_raw_32k
walk_raw_32k.seed := 13

TESTS += walk_short_last
walk_short_last.files := dv/walk/walk.f
walk_short_last.top := tb_walk
walk_short_last.args := +test=short_last +jobs=8
walk_short_last.seed := 14

TESTS += walk_short_last_64
walk_short_last_64.files := dv/walk/walk.f
walk_short_last_64.top := tb_walk
walk_short_last_64.args := +test=short_last +jobs=6 -G PES=64 +name=walk_short_last_64
walk_short_last_64.seed := 15

TESTS += walk_wrap_gaps
walk_wrap_gaps.files := dv/walk/walk.f
walk_wrap_gaps.top := tb_walk
walk_wrap_gaps.args := +test=wrap_gaps +jobs=8
walk_wrap_gaps.seed := 16

TESTS += walk_lane_error
walk_lane_error.files := dv/walk/walk.f
walk_lane_error.top := tb_walk
walk_lane_error.args := +test=lane_error +jobs=4
walk_lane_error.seed := 17

TESTS += walk_abort_restart
walk_abort_restart.files := dv/walk/walk.f
walk_abort_restart.top := tb_walk
walk_abort_restart.args := +test=abort_restart +jobs=8
walk_abort_restart.seed := 18


# Gap runs miss one move a cycle. A gap run moves one step a move, so its decoded segments last
# longer, but a change of run needs segments that the previous run did not fetch ahead, and the
# three decoders are busy with the landings of later passes when the run changes.
TESTS += walk_rate_gap
walk_rate_gap.files := dv/walk/walk.f
walk_rate_gap.top := tb_walk
walk_rate_gap.args := +test=gap_rate -G PES=64 +name=walk_rate_gap
walk_rate_gap.seed := 1

TESTS += walk_rate_gap_32
walk_rate_gap_32.files := dv/walk/walk.f
walk_rate_gap_32.top := tb_walk
walk_rate_gap_32.args := +test=gap_rate -G PES=32 +name=walk_rate_gap_32
walk_rate_gap_32.seed := 1

TESTS += walk_rate_gap_16
walk_rate_gap_16.files := dv/walk/walk.f
walk_rate_gap_16.top := tb_walk
walk_rate_gap_16.args := +test=gap_rate +name=walk_rate_gap_16
walk_rate_gap_16.seed := 1

KNOWN_ISSUES += walk_rate_gap walk_rate_gap_32 walk_rate_gap_16

TESTS += walk_lane_next_64
walk_lane_next_64.files := dv/walk/walk.f
walk_lane_next_64.top := tb_walk
walk_lane_next_64.args := +test=lane_next +jobs=8 -G PES=64 +name=walk_lane_next_64
walk_lane_next_64.seed := 21

TESTS += walk_group2_64
walk_group2_64.files := dv/walk/walk.f
walk_group2_64.top := tb_walk
walk_group2_64.args := +test=group2 +jobs=8 -G PES=64 +name=walk_group2_64
walk_group2_64.seed := 2
