PROOF_DIR := $(BUILD_DIR)/proofs
PROOF_TIMEOUT ?= 1800

# invariant proofs of mutants recorded as equivalent, as <sby file>.<task>
MUTANT_PROOFS := m22.pes16 m22.pes32 m22.pes64 m22.reach16 m22.unchecked16 m114.drawn m114.mutant m114.reach

MUTANT_PROOF_RESULTS := $(foreach p,$(MUTANT_PROOFS),$(PROOF_DIR)/$(p).result)

.PHONY: mutant-proofs

# every proof runs, then any that did not pass fails the target
mutant-proofs:
	@rm -f $(MUTANT_PROOF_RESULTS)
	@$(MAKE) --no-print-directory $(foreach m,$(sort $(basename $(MUTANT_PROOFS))),$(PROOF_DIR)/$(m)/mutant.sv)
	@$(MAKE) --no-print-directory -k $(make_jobs) $(MUTANT_PROOF_RESULTS) || true
	@failed=0; for p in $(MUTANT_PROOFS); do \
	  r=$$(cat $(PROOF_DIR)/$$p.result 2>/dev/null || echo "FAIL no result"); printf '%-20s %s\n' "$$p" "$$r"; \
	  case "$$r" in PASS*) ;; *) failed=1 ;; esac; done; \
	[ $$failed = 0 ] && echo "mutant proofs passed" || { echo "mutant proofs failed"; exit 1; }

# the mutated copy of a row's file, made as scripts/mutants.sh makes it, its module renamed
$(PROOF_DIR)/%/mutant.sv: mutants/table.tsv FORCE
	@mkdir -p $(@D)
	@row=$$(awk -F'\t' -v id=$* '$$1 == id' mutants/table.tsv); \
	  [ -n "$$row" ] || { echo "$*: no row in mutants/table.tsv"; exit 1; }; \
	  file=$$(printf '%s\n' "$$row" | cut -f3); line=$$(printf '%s\n' "$$row" | cut -f4); \
	  old=$$(printf '%s\n' "$$row" | cut -f7); new=$$(printf '%s\n' "$$row" | cut -f8); \
	  module=$$(basename $$file .sv); \
	  OLD=$$old NEW=$$new LINE=$$line awk ' \
	    NR == ENVIRON["LINE"] { \
	      at = index($$0, ENVIRON["OLD"]); \
	      if (at == 0) { bad = 1 } \
	      else { $$0 = substr($$0, 1, at - 1) ENVIRON["NEW"] substr($$0, at + length(ENVIRON["OLD"])) } \
	    } \
	    { print } \
	    END { exit bad }' $$file > $@.tmp || { echo "$*: '$$old' not found on $$file:$$line"; exit 1; }; \
	  sed "s/^module $$module\$$/module $${module}_$*/" $@.tmp > $@; rm -f $@.tmp; \
	  grep -q "^module $${module}_$*\$$" $@ || { echo "$*: module $$module not renamed"; exit 1; }

# an undecided proof, a result other than the task's expectation or a timeout counts as a failure
$(PROOF_DIR)/%.result: FORCE
	@[ -f $(PROOF_DIR)/$(basename $*)/mutant.sv ] || $(MAKE) --no-print-directory $(PROOF_DIR)/$(basename $*)/mutant.sv
	@echo "prove $*"
	@timeout $(PROOF_TIMEOUT) sby -f -d $(PROOF_DIR)/$* \
	  mutants/proofs/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) > $(PROOF_DIR)/$*.log 2>&1; \
	  rc=$$?; status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(PROOF_DIR)/$*.log | tail -1); \
	  expect=$$(sed -n 's/^$(patsubst .%,%,$(suffix $*)): *expect *//p' mutants/proofs/$(basename $*).sby); \
	  if [ $$rc = 0 ] && [ "$$status" = PASS ] && [ -z "$$expect" ]; then echo PASS > $@; \
	  elif [ $$rc = 0 ] && [ "$$status" = FAIL ] && [ "$$expect" = fail ]; then echo "PASS (fails as expected)" > $@; \
	  else echo "FAIL $${status:-rc=$$rc}" > $@; fi
