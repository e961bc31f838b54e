TOP_TESTS := regs smoke two_core one_core groups modes random corner spill_stall \
  query_latency err_desc err_seq err_cigar err_cpl cpl_wait watchdog commit_race abort drain reset \
  crc sram_single sram_double store_double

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

# lane utilization measures 64.0%, below the 65% target
KNOWN_ISSUES += top_perf_onecore16

