TOP_TESTS := regs smoke two_core one_core groups modes random corner spill_stall \
  query_latency err_desc err_seq err_cigar err_cpl cpl_wait watchdog commit_race abort drain reset \
  crc sram_single sram_double store_double err_desc_beat cigar_poison watchdog_hold corr_once \
  abort_restart gap_wrap wdog_handoff2 wdog_handoff16 step_count

# the three measured targets run longer
TOP_TARGETS := perf_score16 perf_onecore16 crc_cost

TESTS += $(addprefix top_,$(TOP_TESTS) $(TOP_TARGETS))

$(foreach t,$(TOP_TESTS) $(TOP_TARGETS), \
  $(eval top_$(t).files := dv/top/top_tb.f) \
  $(eval top_$(t).top := tb_top) \
  $(eval top_$(t).args := +test=$(t)) \
  $(eval top_$(t).seed := 1) \
  $(eval top_$(t).random_init := msw_top))

# the random mixes again on other seeds
TESTS += top_random_seed2 top_crc_seed3
top_random_seed2.files := dv/top/top_tb.f
top_random_seed2.top := tb_top
top_random_seed2.args := +test=random +name=random_seed2
top_random_seed2.seed := 2
top_random_seed2.random_init := msw_top
top_crc_seed3.files := dv/top/top_tb.f
top_crc_seed3.top := tb_top
top_crc_seed3.args := +test=crc +name=crc_seed3
top_crc_seed3.seed := 3
top_crc_seed3.random_init := msw_top

# the walk's steps come from the reference model of the traceback code, and the store's lane
# layout from its block index
TESTS += top_store_neighbour
top_store_neighbour.files := dv/top/top_tb.f
top_store_neighbour.top := tb_top
top_store_neighbour.args := +test=store_neighbour +define+MSW_TB_CODE_MODEL
top_store_neighbour.seed := 1
top_store_neighbour.random_init := msw_top

# the same tests at three more builds, as NUM_CORES PES_PER_CORE TB_STORE_KIB
TOP_BUILDS := c2p16s32 c4p32s64 c8p64s32
TOP_BUILD_c2p16s32 := -G NUM_CORES=2 -G PES_PER_CORE=16 -G TB_STORE_KIB=32
TOP_BUILD_c4p32s64 := -G NUM_CORES=4 -G PES_PER_CORE=32 -G TB_STORE_KIB=64
TOP_BUILD_c8p64s32 := -G NUM_CORES=8 -G PES_PER_CORE=64 -G TB_STORE_KIB=32
TOP_BUILD_TESTS := smoke groups modes random corner err_seq reset

TESTS += $(foreach b,$(TOP_BUILDS),$(addprefix top_$(b)_,$(TOP_BUILD_TESTS)))

$(foreach b,$(TOP_BUILDS),$(foreach t,$(TOP_BUILD_TESTS), \
  $(eval top_$(b)_$(t).files := dv/top/top_tb.f) \
  $(eval top_$(b)_$(t).top := tb_top) \
  $(eval top_$(b)_$(t).args := +test=$(t) +name=$(b)_$(t) $(TOP_BUILD_$(b))) \
  $(eval top_$(b)_$(t).seed := 1) \
  $(eval top_$(b)_$(t).random_init := msw_top)))

# jobs of unrelated sequences whose stores fall behind, only where a raw record is wider than
# a store word
TESTS += top_c8p64s32_store_behind
top_c8p64s32_store_behind.files := dv/top/top_tb.f
top_c8p64s32_store_behind.top := tb_top
top_c8p64s32_store_behind.args := +test=store_behind +name=c8p64s32_store_behind $(TOP_BUILD_c8p64s32)
top_c8p64s32_store_behind.seed := 1
top_c8p64s32_store_behind.random_init := msw_top
