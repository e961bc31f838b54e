$(call msw_test,walk_one_core,dv/walk/walk.f,tb_walk,+test=one_core +jobs=30 +stall=10,1)
$(call msw_test,walk_group2,dv/walk/walk.f,tb_walk,+test=group2 +jobs=15,2)
$(call msw_test,walk_group4,dv/walk/walk.f,tb_walk,+test=group4 +jobs=12,3)
$(call msw_test,walk_rate,dv/walk/walk.f,tb_walk,+test=rate -G PES=64,1)
$(call msw_test,walk_rate_16,dv/walk/walk.f,tb_walk,+test=rate +name=walk_rate_16,1)
$(call msw_test,walk_gaps,dv/walk/walk.f,tb_walk,+test=gaps,9)
$(call msw_test,walk_flip1,dv/walk/walk.f,tb_walk,+test=flip1 +jobs=15,4)
$(call msw_test,walk_flip2,dv/walk/walk.f,tb_walk,+test=flip2 +jobs=15,5)
$(call msw_test,walk_narrow,dv/walk/walk.f,tb_walk,+test=narrow +jobs=20 -G PES=64 +name=walk_narrow,20)
$(call msw_test,walk_flip_index,dv/walk/walk.f,tb_walk,+test=flip_index +jobs=10,19)
$(call msw_test,walk_abort,dv/walk/walk.f,tb_walk,+test=abort +jobs=10,6)
$(call msw_test,walk_overflow,dv/walk/walk.f,tb_walk,+test=overflow,7)
$(call msw_test,walk_index_full,dv/walk/walk.f,tb_walk,+test=index_full,8)
$(call msw_test,walk_one_core_64,dv/walk/walk.f,tb_walk,+test=one_core +jobs=12 -G PES=64 +name=walk_one_core_64,10)
$(call msw_test,walk_ring,dv/walk/walk.f,tb_walk,+test=ring +jobs=12,11)
$(call msw_test,walk_stale,dv/walk/walk.f,tb_walk,+test=stale,12)
$(call msw_test,walk_rate_32,dv/walk/walk.f,tb_walk,+test=rate -G PES=32 +name=walk_rate_32,1)

# narrower store words limit the rate, which is printed without a threshold
$(call msw_test,walk_rate_64k,dv/walk/walk.f,tb_walk_64,+test=rate +no_threshold -G TB_STORE_KIB=64 +name=walk_rate_64k,1)
$(call msw_test,walk_rate_32k,dv/walk/walk.f,tb_walk_64,+test=rate +no_threshold -G TB_STORE_KIB=32 +name=walk_rate_32k,1)
$(call msw_test,walk_raw_32k,dv/walk/walk.f,tb_walk_64,+test=raw +jobs=4 +stall=65 -G TB_STORE_KIB=32 +name=walk_raw_32k,13)
$(call msw_test,walk_short_last,dv/walk/walk.f,tb_walk,+test=short_last +jobs=8,14)
$(call msw_test,walk_short_last_64,dv/walk/walk.f,tb_walk,+test=short_last +jobs=6 -G PES=64 +name=walk_short_last_64,15)
$(call msw_test,walk_wrap_gaps,dv/walk/walk.f,tb_walk,+test=wrap_gaps +jobs=8,16)
$(call msw_test,walk_lane_error,dv/walk/walk.f,tb_walk,+test=lane_error +jobs=4,17)
$(call msw_test,walk_abort_restart,dv/walk/walk.f,tb_walk,+test=abort_restart +jobs=8,18)

# Gap runs miss one move a cycle. A gap run moves one step a move, so its decoded segments last
# longer, but a change of run needs segments that the previous run did not fetch ahead, and the
# three decoders are busy with the landings of later passes when the run changes.
$(call msw_test,walk_rate_gap,dv/walk/walk.f,tb_walk,+test=gap_rate -G PES=64 +name=walk_rate_gap,1)
$(call msw_test,walk_rate_gap_32,dv/walk/walk.f,tb_walk,+test=gap_rate -G PES=32 +name=walk_rate_gap_32,1)
$(call msw_test,walk_rate_gap_16,dv/walk/walk.f,tb_walk,+test=gap_rate +name=walk_rate_gap_16,1)

KNOWN_ISSUES += walk_rate_gap walk_rate_gap_32 walk_rate_gap_16

$(call msw_test,walk_lane_next_64,dv/walk/walk.f,tb_walk,+test=lane_next +jobs=8 -G PES=64 +name=walk_lane_next_64,21)
$(call msw_test,walk_group2_64,dv/walk/walk.f,tb_walk,+test=group2 +jobs=8 -G PES=64 +name=walk_group2_64,2)

# adaptive bands: pass jumps and handoffs across the wrap with a shift of D, one core and two
$(call msw_test,walk_band_diag,dv/walk/walk.f,tb_walk,+test=band_diag +jobs=8 +name=walk_band_diag,22)
$(call msw_test,walk_band_diag_64,dv/walk/walk.f,tb_walk,+test=band_diag +jobs=6 -G PES=64 +name=walk_band_diag_64,23)
$(call msw_test,walk_band_gap,dv/walk/walk.f,tb_walk,+test=band_gap +jobs=8 +name=walk_band_gap,24)
$(call msw_test,walk_band_gap_64,dv/walk/walk.f,tb_walk,+test=band_gap +jobs=6 -G PES=64 +name=walk_band_gap_64,25)

# Z-drop: walks from B with the trailing clip on groups of one, two and four cores, and dropped
# jobs whose stores lose blocks before, at and after the end cell's row
$(call msw_test,walk_zdrop,dv/walk/walk.f,tb_walk,+test=zdrop +jobs=45,26)
$(call msw_test,walk_zdrop_64,dv/walk/walk.f,tb_walk,+test=zdrop +jobs=18 -G PES=64 +name=walk_zdrop_64,27)
$(call msw_test,walk_zdrop_lost,dv/walk/walk.f,tb_walk,+test=zdrop_lost +jobs=27,28)
$(call msw_test,walk_zdrop_keep,dv/walk/walk.f,tb_walk,+test=zdrop_keep +jobs=12,29)
$(call msw_test,walk_zdrop_keep_64,dv/walk/walk.f,tb_walk,+test=zdrop_keep +jobs=6 -G PES=64 +name=walk_zdrop_keep_64,30)

# store bits of global and semi-global pairs with Z = 0 and with a threshold that never drops,
# printed without a threshold
$(call msw_test,walk_zdrop_code,dv/walk/walk.f,tb_walk,+test=zdrop_code +jobs=4,31)

# adaptive streams whose stores lose blocks from a drawn block on, the lost row of every core
$(call msw_test,walk_band_lost,dv/walk/walk.f,tb_walk,+test=band_lost +jobs=8,32)
$(call msw_test,walk_band_lost_64,dv/walk/walk.f,tb_walk,+test=band_lost +jobs=6 -G PES=64 +name=walk_band_lost_64,33)
