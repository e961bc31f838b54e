# compression of the traceback store, one test per PE count and band, three modes each
TBCODE_PES := 16 32 64
TBCODE_BANDS := 128 256 1024
TBCODE_TESTS := $(foreach p,$(TBCODE_PES),$(foreach b,$(TBCODE_BANDS),tbcode_$(p)_$(b)))
TESTS += $(TBCODE_TESTS)

# a 1,024-column band of 1,000-base queries overflows one core's store, so that band uses 500 bases
tbcode_query = $(if $(filter 1024,$(1)),500,1000)

define tbcode_test
tbcode_$(1)_$(2).files := dv/tbcode/tbcode.f
tbcode_$(1)_$(2).top := tb_tbcode_$(1)
tbcode_$(1)_$(2).args := +query=$(call tbcode_query,$(2)) +flank=100 +width=$(2) +pairs=2 +name=tbcode_$(1)_$(2)
tbcode_$(1)_$(2).seed := 1
endef
$(foreach p,$(TBCODE_PES),$(foreach b,$(TBCODE_BANDS),$(eval $(call tbcode_test,$(p),$(b)))))

# store bits against raw pointer bits, one line a case
.PHONY: tbcode
tbcode: $(foreach t,$(TBCODE_TESTS),$(TEST_DIR)/$(t)/result)
	@for t in $(TBCODE_TESTS); do grep -hE "^tbcode [a-z-]+ band" $(TEST_DIR)/$$t/sim.log || echo "$$t: no result"; done
	@for t in $(TBCODE_TESTS); do grep -hE "^TEST " $(TEST_DIR)/$$t/sim.log || echo "TEST $$t FAIL no pass line"; done

TESTS += tb_active
tb_active.files := dv/tbcode/tb_active.f
tb_active.top := tb_tb_active
tb_active.args := +jobs=40
tb_active.seed := 1

TESTS += tb_active_16
tb_active_16.files := dv/tbcode/tb_active.f
tb_active_16.top := tb_tb_active_16
tb_active_16.args := +jobs=40 +name=tb_active_16
tb_active_16.seed := 2
