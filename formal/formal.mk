FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 600

# proofs as <sby file>.<task>, the longest first
FORMAL_PROOFS := \
  ring_pair.bmc ring_pair.fast sched.cores8 ring_pair.cover sbuf.cores2 ring_pair.follow \
  ring_link_progress.error1 sched.cores4 ring.stops3 ring_link_progress.clean ring_link.bmc \
  sbuf_wr_mux.outstanding4 ring_router.prove fifo.depth4 fifo.depth3 sbuf_wr_mux.outstanding3 \
  rr_arb.n4 rr_arb.n5

FORMAL_RESULTS := $(foreach p,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(p).result)

.PHONY: formal

# every proof runs, then any that did not pass fails the target
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k $(make_jobs) $(FORMAL_RESULTS) || true
	@failed=0; for p in $(FORMAL_PROOFS); do \
	  r=$$(cat $(FORMAL_DIR)/$$p.result 2>/dev/null || echo "FAIL no result"); printf '%-28s %s\n' "$$p" "$$r"; \
	  [ "$$r" = PASS ] || failed=1; done; \
	[ $$failed = 0 ] && echo "formal passed" || { echo "formal failed"; exit 1; }

# an undecided proof or a timeout counts as a failure
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@echo "prove $*"
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* \
	  formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) > $(FORMAL_DIR)/$*.log 2>&1; \
	  rc=$$?; status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(FORMAL_DIR)/$*.log | tail -1); \
	  [ $$rc = 0 ] && [ "$$status" = PASS ] && echo PASS > $@ || echo "FAIL $${status:-rc=$$rc}" > $@
