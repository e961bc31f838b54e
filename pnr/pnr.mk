# place and route of each unit at 4 cores of 16 PEs with 32 KiB stores, outside CI
PNR_RUNS ?= ras sched host_if dma sbuf ring_stop tb_store lane_array pass_ctrl tb_walk
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 2

pnr_top = $(shell sed -n 's/^export DESIGN_NAME *= *//p' pnr/$(1)/config.mk)
pnr_params = $(shell sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' pnr/$(1)/config.mk \
  | awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}')

.PHONY: pnr pnr-check
pnr:
	@failed=""; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run || failed="$$failed $$run"; done; \
	[ -z "$$failed" ] && echo "pnr passed: $(PNR_RUNS)" || { echo "pnr failed:$$failed"; exit 1; }

# synthesis, then the router, then the report check
pnr-%: $(LINT_DIR)/all.f
	@test -f pnr/$*/config.mk || { echo "no layout run $*"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	$(call synth_capped,$(call pnr_top,$*),$(call pnr_params,$*),$(LINT_DIR)/all.f,$(PNR_DIR)/$*/synth,pnr/$*/constraint.sdc)
	$(call pnr_flow_cmd,pnr/$*/config.mk,$(PNR_DIR)/$*,$(PNR_CORES)) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/$*/flow.log; exit 1; }
	@pnr/check_reports.py $(PNR_DIR)/$* pnr/$*/config.mk

# report check of runs already made
pnr-check:
	@failed=""; for run in $(PNR_RUNS); do \
	  pnr/check_reports.py $(PNR_DIR)/$$run pnr/$$run/config.mk || failed="$$failed $$run"; done; \
	[ -z "$$failed" ] || { echo "pnr check failed:$$failed"; exit 1; }
