TESTS += tbcode
tbcode.files := dv/tbcode/tbcode.f
tbcode.top := tb_tbcode
tbcode.args := +query=1000 +flank=100 +width=256 +pairs=2
tbcode.seed := 1

# compression of the traceback store per mode, printed from the test's log
.PHONY: tbcode
tbcode: $(TEST_DIR)/tbcode/result
	@grep -E "^(tbcode|TEST)" $(TEST_DIR)/tbcode/sim.log
