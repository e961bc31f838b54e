TESTS += tbcode
tbcode.files := dv/tbcode/tbcode.f
tbcode.top := tb_tbcode
tbcode.args := +query=1000 +flank=100 +width=256 +pairs=2
tbcode.seed := 1

# compression of the traceback store per mode, printed from the test's log
.PHONY: tbcode
tbcode: $(TEST_DIR)/tbcode/result
	@grep -E "^(tbcode|TEST)" $(TEST_DIR)/tbcode/sim.log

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
