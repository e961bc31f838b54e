TOP_TESTS := regs smoke two_core one_core groups modes random corner spill_stall \
  query_latency err_desc err_seq err_cigar err_cpl cpl_wait watchdog commit_race abort drain reset \
  crc sram_single sram_double store_double err_desc_beat cigar_poison watchdog_hold corr_once \
  abort_restart gap_wrap wdog_handoff2 wdog_handoff16 step_count

# the measured targets run longer
TOP_TARGETS := perf_score16 perf_onecore16 crc_cost perf_score16_band perf_onecore16_band

$(foreach t,$(TOP_TESTS) $(TOP_TARGETS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top))

# the random mixes again on other seeds
$(call msw_test,top_random_seed2,dv/top/top_tb.f,tb_top,+test=random +name=random_seed2,2,msw_top)
$(call msw_test,top_crc_seed3,dv/top/top_tb.f,tb_top,+test=crc +name=crc_seed3,3,msw_top)

# the walk's steps come from the reference model of the traceback code, and the store's lane
# layout from its block index
$(call msw_test,top_store_neighbour,dv/top/top_tb.f,tb_top,+test=store_neighbour +define+MSW_TB_CODE_MODEL,1,msw_top)

# the same tests at three more builds, as NUM_CORES PES_PER_CORE TB_STORE_KIB
TOP_BUILDS := c2p16s32 c4p32s64 c8p64s32
TOP_BUILD_c2p16s32 := -G NUM_CORES=2 -G PES_PER_CORE=16 -G TB_STORE_KIB=32
TOP_BUILD_c4p32s64 := -G NUM_CORES=4 -G PES_PER_CORE=32 -G TB_STORE_KIB=64
TOP_BUILD_c8p64s32 := -G NUM_CORES=8 -G PES_PER_CORE=64 -G TB_STORE_KIB=32
TOP_BUILD_TESTS := smoke groups modes random corner err_seq reset

$(foreach b,$(TOP_BUILDS),$(foreach t,$(TOP_BUILD_TESTS), \
  $(call msw_test,top_$(b)_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=$(b)_$(t) $(TOP_BUILD_$(b)),1,msw_top)))

# jobs of unrelated sequences whose stores fall behind, only where a raw record is wider than
# a store word
$(call msw_test,top_c8p64s32_store_behind,dv/top/top_tb.f,tb_top, \
  +test=store_behind +name=c8p64s32_store_behind $(TOP_BUILD_c8p64s32),1,msw_top)

# ring link faults, at the default build and at 4 cores of 16 PEs with 32 KiB stores
TOP_LINK_TESTS := link_fail link_fail_crc link_dead link_outside link_crc_burst link_queued
TOP_BUILD_c4p16s32 := -G NUM_CORES=4 -G PES_PER_CORE=16 -G TB_STORE_KIB=32

$(foreach t,$(TOP_LINK_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top) \
  $(call msw_test,top_c4p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c4p16s32_$(t) $(TOP_BUILD_c4p16s32),1,msw_top))

# adaptive band, at the default build and at 4 cores of 16 PEs, the 16-core drifting pairs at
# the default build alone, and the spill case at 32 PEs.
# The long job and the overflow take the store's fill from the traceback code model.
TOP_BAND_TESTS := band_drift band_spill band_detach band_reach band_column0 band_window \
  band_rules band_invalid band_walk band_retry band_abort band_step_count
TOP_BAND_CODE_TESTS := band_passes band_overflow

$(foreach t,$(TOP_BAND_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top) \
  $(call msw_test,top_c4p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c4p16s32_$(t) $(TOP_BUILD_c4p16s32),1,msw_top))
$(foreach t,$(TOP_BAND_CODE_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +define+MSW_TB_CODE_MODEL,1,msw_top) \
  $(call msw_test,top_c4p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c4p16s32_$(t) +define+MSW_TB_CODE_MODEL $(TOP_BUILD_c4p16s32),1,msw_top))
$(call msw_test,top_band_drift16,dv/top/top_tb.f,tb_top,+test=band_drift16,1,msw_top)
$(call msw_test,top_c4p32s64_band_spill,dv/top/top_tb.f,tb_top,+test=band_spill +name=c4p32s64_band_spill $(TOP_BUILD_c4p32s64),1,msw_top)

# z-drop, at the default build and at 4 cores of 16 PEs with 32 KiB stores
TOP_ZDROP_TESTS := zdrop_pairs zdrop_rows zdrop_high zdrop_ties zdrop_cells

$(foreach t,$(TOP_ZDROP_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top) \
  $(call msw_test,top_c4p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c4p16s32_$(t) $(TOP_BUILD_c4p16s32),1,msw_top))

# the pairs and the cell counts again on another seed, under drawn memory latency and stalls, at
# the small build only, to keep CI's time
TOP_ZDROP_TRAFFIC_TESTS := zdrop_pairs zdrop_cells

$(foreach t,$(TOP_ZDROP_TRAFFIC_TESTS), \
  $(call msw_test,top_c4p16s32_$(t)_traffic,dv/top/top_tb.f,tb_top, \
    +test=$(t) +traffic +name=c4p16s32_$(t)_traffic $(TOP_BUILD_c4p16s32),2,msw_top))

# adaptive jobs that end UNREACHED, then jobs on the same cores
$(call msw_test,top_band_unreached,dv/top/top_tb.f,tb_top,+test=band_unreached,1,msw_top)
$(call msw_test,top_c4p16s32_band_unreached,dv/top/top_tb.f,tb_top,+test=band_unreached +name=c4p16s32_band_unreached $(TOP_BUILD_c4p16s32),1,msw_top)

# Z-drop against a slow memory, errors after the last pass, the adaptive band, retries and a
# full traceback store, at the default build and at 4 cores of 16 PEs, and the targets with a Z
# that never drops
TOP_ZDROP_FAULT_TESTS := zdrop_latency zdrop_slice_err zdrop_band zdrop_retry
TOP_ZDROP_TARGETS := perf_score16_zdrop perf_onecore16_zdrop

$(foreach t,$(TOP_ZDROP_FAULT_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top) \
  $(call msw_test,top_c4p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c4p16s32_$(t) $(TOP_BUILD_c4p16s32),1,msw_top))
$(call msw_test,top_zdrop_store,dv/top/top_tb.f,tb_top,+test=zdrop_store +define+MSW_TB_CODE_MODEL,1,msw_top)
$(call msw_test,top_c4p16s32_zdrop_store,dv/top/top_tb.f,tb_top, \
  +test=zdrop_store +name=c4p16s32_zdrop_store +define+MSW_TB_CODE_MODEL $(TOP_BUILD_c4p16s32),1,msw_top)
$(foreach t,$(TOP_ZDROP_TARGETS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top))

# the commit of a dropped job held by an open read of a slice after its last pass, with and
# without a SLVERR on it, on one core and on a two-core group, at 4 cores of 16 PEs
$(call msw_test,top_c4p16s32_zdrop_wait,dv/top/top_tb.f,tb_top, \
  +test=zdrop_wait +name=c4p16s32_zdrop_wait $(TOP_BUILD_c4p16s32),1,msw_top)
$(call msw_test,top_c4p16s32_zdrop_wait2,dv/top/top_tb.f,tb_top, \
  +test=zdrop_wait2 +name=c4p16s32_zdrop_wait2 $(TOP_BUILD_c4p16s32),1,msw_top)

# EXOKAY answers on each kind of transfer, and completion writes that go on past failed entries,
# at 2 cores of 16 PEs with 32 KiB stores
TOP_RESPONSE_TESTS := exokay_desc exokay_seq exokay_cigar exokay_cpl cpl_continue cpl_continue2

$(foreach t,$(TOP_RESPONSE_TESTS), \
  $(call msw_test,top_c2p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c2p16s32_$(t) $(TOP_BUILD_c2p16s32),1,msw_top))

# a band far left of its window over two and three passes, and late target beats of a committed
# job on one slot, at the default build and at 2 cores of 16 PEs with 32 KiB stores
TOP_LOAD_TESTS := load_once late_beats

$(foreach t,$(TOP_LOAD_TESTS), \
  $(call msw_test,top_$(t),dv/top/top_tb.f,tb_top,+test=$(t),1,msw_top) \
  $(call msw_test,top_c2p16s32_$(t),dv/top/top_tb.f,tb_top,+test=$(t) +name=c2p16s32_$(t) $(TOP_BUILD_c2p16s32),1,msw_top))

# a host abort of a dropped job while its commit waits for a held query read, on one and two
# cores, at the default build and at 2 cores of 16 PEs with 32 KiB stores
$(call msw_test,top_abort_settle,dv/top/top_tb.f,tb_top,+test=abort_settle,1,msw_top)
$(call msw_test,top_c2p16s32_abort_settle,dv/top/top_tb.f,tb_top, \
  +test=abort_settle +name=c2p16s32_abort_settle $(TOP_BUILD_c2p16s32),1,msw_top)

# the walker's moves a cycle on a walk over long gap runs with 128 KiB stores, at the default
# build and at 4 cores of 32 and of 16 PEs; it misses one move a cycle, as the walker bench's
# gap walks do
TOP_BUILD_c4p32s128 := -G NUM_CORES=4 -G PES_PER_CORE=32 -G TB_STORE_KIB=128
TOP_BUILD_c4p16s128 := -G NUM_CORES=4 -G PES_PER_CORE=16 -G TB_STORE_KIB=128
$(call msw_test,top_walk_rate_gap,dv/top/top_tb.f,tb_top,+test=walk_rate_gap,1,msw_top)
$(foreach b,c4p32s128 c4p16s128, \
  $(call msw_test,top_$(b)_walk_rate_gap,dv/top/top_tb.f,tb_top,+test=walk_rate_gap +name=$(b)_walk_rate_gap $(TOP_BUILD_$(b)),1,msw_top))
KNOWN_ISSUES += top_walk_rate_gap top_c4p32s128_walk_rate_gap top_c4p16s128_walk_rate_gap
