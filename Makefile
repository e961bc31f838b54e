SHELL := /bin/bash

# platform macros the RAM wrappers map onto; each has a model in dv/models and a Liberty file in the platform
export RAM_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
  fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

include tools/tools.mk

BUILD_DIR := build
TEST_DIR := $(BUILD_DIR)/test
LINT_DIR := $(BUILD_DIR)/lint

# Each simulation runs on a processor that no other job holds (scripts/one_cpu.sh). Make copies in
# other folders, such as the mutants', share the locks through the environment.
export CPU_LOCKS ?= $(CURDIR)/$(BUILD_DIR)/cpu_locks
ONE_CPU = $(CURDIR)/scripts/one_cpu.sh $(CPU_LOCKS)

# shipped builds as NUM_CORES PES_PER_CORE TB_STORE_KIB
BUILD_DEFAULT := NUM_CORES=16 PES_PER_CORE=64 TB_STORE_KIB=128
BUILD_SMALL := NUM_CORES=2 PES_PER_CORE=16 TB_STORE_KIB=32
BUILDS := default small
BUILD_default := $(BUILD_DEFAULT)
BUILD_small := $(BUILD_SMALL)

JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 1); [ $$n -gt 8 ] && n=8; echo $$n)

# a make started by another with job slots shares them
make_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# tests from every bench
TESTS :=
KNOWN_ISSUES :=
include dv/common/msw_test.mk
include $(sort $(wildcard dv/*/tests.mk))

# The longest tests start first, so that on two job slots none of them is left running
# alone at the end. The list holds the longest runs of the test and coverage steps.
TEST_LONG := top_zdrop_store top_wdog_handoff16 top_crc_cost top_perf_onecore16_zdrop \
  top_perf_score16_zdrop top_abort_restart top_perf_score16 top_zdrop_retry top_zdrop_slice_err \
  top_perf_score16_band top_cigar_poison top_watchdog_hold top_err_desc_beat \
  top_c8p64s32_store_behind top_wdog_handoff2 top_store_double top_sram_single top_sram_double \
  top_corr_once top_store_neighbour top_crc top_c4p32s64_random top_c8p64s32_random top_step_count \
  top_perf_onecore16 top_perf_onecore16_band top_c8p64s32_corner top_c8p64s32_groups top_err_cpl \
  top_c4p32s64_corner walk_rate_32k
test_top = $(foreach t,$(TESTS),$(if $(filter tb_top,$($(t).top)),$(t)))
TEST_ORDER := $(foreach t,$(TEST_LONG),$(filter $(t),$(TESTS))) $(filter-out $(TEST_LONG),$(test_top)) \
  $(filter-out $(TEST_LONG) $(test_top),$(TESTS))

# coverage and formal targets
include $(wildcard coverage/coverage.mk formal/formal.mk mutants/proofs/proofs.mk)

# place and route, outside CI
include pnr/pnr.mk

# unit tops, linted while the top level is missing
LINT_TOP.common := msw_ram_sp msw_ram_1r1w msw_ecc_enc msw_ecc_dec msw_crc16 msw_fifo msw_rr_arb
LINT_TOP.pe := msw_pe msw_lane_array msw_pass_ctrl msw_zdrop_sel msw_zdrop_unit
LINT_TOP.tb_store := msw_tb_store
LINT_TOP.tb_walk := msw_tb_walk
LINT_TOP.ring := msw_ring_stop
LINT_TOP.core := msw_core
LINT_TOP.sbuf := msw_sbuf
LINT_TOP.dma := msw_dma
LINT_TOP.sched := msw_sched
LINT_TOP.ras := msw_ras
LINT_TOP.host := msw_host_if
LINT_TOP.top := msw_top

BASE_LISTS := rtl/pkg/pkg.f rtl/if/if.f rtl/common/common.f
PRESENT_UNITS := $(filter-out pkg if,$(patsubst rtl/%/,%,$(dir $(wildcard rtl/*/*.f))))
LINT_UNITS := $(if $(wildcard rtl/top/top.f),top,$(PRESENT_UNITS))
unit_tops = $(foreach t,$(or $(LINT_TOP.$(1)),msw_$(1)),$(if $(wildcard rtl/$(1)/$(t).sv),$(t)))
LINT_MODEL := $(RAM_MACROS:%=dv/models/%.sv)
LINT_RULES := lint/verilator.vlt
# the dataflow and reorder passes only optimize, and took over half of the default build's lint
LINT_VERILATOR_FLAGS := -fno-dfg -fno-reorder
lint_rules = $(LINT_RULES) $(if $(filter top,$(1)),,lint/unit.vlt)

.PHONY: all help test lint elab mutants model synth synth-unit clean
.PHONY: FORCE

all: lint test elab

help:
	@echo "targets: lint test elab mutants model synth synth-unit UNIT=<top> clean"
	@echo "outside CI: synth-table synth-split pnr pnr-<run> pnr-check pnr-equiv gate-netlist gate-reset gate-test"
	@echo "one test: make build/test/<name>/result"

# file list of one unit with its dependencies, flattened
$(LINT_DIR)/%.f: FORCE
	@mkdir -p $(@D)
	@scripts/filelist.sh $(BASE_LISTS) $(wildcard rtl/$*/$*.f) > $@

# lint
lint_params = $(if $(filter top,$(1)),$(BUILD_$(2)),)
lint_builds = $(if $(filter top,$(1)),$(BUILDS),default)

# every top, build and linter is its own run, so the runs share the cores
LINT_TOOLS := verilator slang
LINT_RUNS := $(foreach u,$(LINT_UNITS),$(foreach t,$(call unit_tops,$(u)),$(foreach b,$(call lint_builds,$(u)), \
  $(foreach l,$(LINT_TOOLS),$(LINT_DIR)/$(l)/$(u)/$(t)/$(b).log))))
lint_word = $(word $(1),$(subst /, ,$(2)))

lint: $(foreach u,$(LINT_UNITS),$(LINT_DIR)/$(u).f)
	@echo "lint units: $(LINT_UNITS) (from the rtl/<unit>/<unit>.f lists present)"
	@$(MAKE) --no-print-directory -k $(make_jobs) $(LINT_RUNS) && echo "lint passed" || { echo "lint failed"; exit 1; }

$(LINT_DIR)/verilator/%.log: FORCE
	@mkdir -p $(@D) && rm -f $@
	@echo "lint $(call lint_word,2,$*) ($(call lint_word,3,$*) build) with verilator"
	@verilator --lint-only --quiet -Wall $(LINT_VERILATOR_FLAGS) $(call lint_rules,$(call lint_word,1,$*)) -f $(LINT_DIR)/$(call lint_word,1,$*).f \
	  $(LINT_MODEL) --top-module $(call lint_word,2,$*) \
	  $(foreach p,$(call lint_params,$(call lint_word,1,$*),$(call lint_word,3,$*)),-G$(p)) > $@.tmp 2>&1 \
	  || { cat $@.tmp; exit 1; }
	@cat $@.tmp; mv $@.tmp $@

$(LINT_DIR)/slang/%.log: FORCE
	@mkdir -p $(@D) && rm -f $@
	@echo "lint $(call lint_word,2,$*) ($(call lint_word,3,$*) build) with slang"
	@slang --quiet $(if $(filter top,$(call lint_word,1,$*)),,--allow-toplevel-iface-ports) \
	  -f $(LINT_DIR)/$(call lint_word,1,$*).f $(LINT_MODEL) --top $(call lint_word,2,$*) \
	  $(foreach p,$(call lint_params,$(call lint_word,1,$*),$(call lint_word,3,$*)),-G $(p)) > $@.tmp 2>&1 \
	  || { cat $@.tmp; exit 1; }
	@cat $@.tmp; mv $@.tmp $@

# elaboration checks
elab: $(foreach u,$(LINT_UNITS),$(LINT_DIR)/$(u).f)
	@failed=0; $(foreach u,$(LINT_UNITS),$(foreach t,$(call unit_tops,$(u)),$(foreach b,$(call lint_builds,$(u)), \
	  echo "elab $(t) ($(b) build)"; \
	  $(call elab_cmd,$(t),$(call lint_params,$(u),$(b)),$(LINT_DIR)/$(u).f) > $(LINT_DIR)/elab_$(t)_$(b).log 2>&1 \
	    || { cat $(LINT_DIR)/elab_$(t)_$(b).log; failed=1; }; \
	  grep -E "^(Warning|ERROR)" $(LINT_DIR)/elab_$(t)_$(b).log || true; ))) \
	[ $$failed = 0 ] && echo "elab passed" || { echo "elab failed"; exit 1; }

# tests, each in its own folder, which links the repository's top entries so that list paths resolve
TEST_RESULTS := $(foreach t,$(TEST_ORDER),$(TEST_DIR)/$(t)/result)

test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k $(make_jobs) $(TEST_RESULTS) || true
	@scripts/test_summary.sh $(TEST_DIR) "$(TESTS)" "$(KNOWN_ISSUES)"

$(TEST_DIR)/%/result: FORCE
	@mkdir -p $(@D)
	@for d in *; do [ $$d = $(BUILD_DIR) ] || ln -sfn ../../../$$d $(@D)/$$d; done
	@echo "run $*"
	@cd $(@D) && { $(call sim_cmd,$($*.files),$($*.top),$(or $($*.seed),1),$($*.args),$($*.random_init)) > sim.log 2>&1; \
	  echo $$? > exit_code; }
	@touch $@

# mutants of the units whose tests pass
mutants:
	@JOBS=$(JOBS) scripts/mutants.sh mutants/table.tsv mutants/units.txt mutants/waivers.txt

# register arrays over the flop limit at the default build, from the elaborated tree
RAM_AUDIT_LIMIT := 4096
.PHONY: ram-audit
ram-audit: $(LINT_DIR)/top.f
	@mkdir -p $(BUILD_DIR)/ram_audit
	@verilator --json-only --quiet -Wno-fatal -Wno-lint -Wno-style -f $(LINT_DIR)/top.f $(LINT_MODEL) \
	  --top-module msw_top $(foreach p,$(BUILD_DEFAULT),-G$(p)) --Mdir $(BUILD_DIR)/ram_audit
	@scripts/ram_audit.py $(BUILD_DIR)/ram_audit/Vmsw_top.tree.json $(RAM_AUDIT_LIMIT)

# Murphi models, outside CI
MODEL_TIMEOUT ?= 300
model:
	@command -v rumur >/dev/null || apt-get install -y rumur
	@set -e; mkdir -p $(BUILD_DIR)/model; for m in $(wildcard model/*.m); do \
	  n=$$(basename $$m .m); echo "model $$n"; \
	  rumur --output $(BUILD_DIR)/model/$$n.c $$m; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$n $(BUILD_DIR)/model/$$n.c -lpthread; \
	  timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$$n > $(BUILD_DIR)/model/$$n.log 2>&1 \
	    || { tail -20 $(BUILD_DIR)/model/$$n.log; echo "model $$n failed"; exit 1; }; \
	  tail -3 $(BUILD_DIR)/model/$$n.log; done

# synthesis at the slow corner, outside CI
SYNTH_DIR := $(BUILD_DIR)/synth
UNIT ?= msw_top
UNIT_PARAMS ?=

synth: $(LINT_DIR)/top.f
	$(call synth_capped,msw_top,$(BUILD_DEFAULT),$(LINT_DIR)/top.f,$(SYNTH_DIR)/msw_top,syn/msw.sdc)

synth-unit: $(LINT_DIR)/all.f
	$(call synth_capped,$(UNIT),$(UNIT_PARAMS),$(LINT_DIR)/all.f,$(SYNTH_DIR)/$(UNIT),syn/msw.sdc)

# the default build in two parts: one core at full size, a timing model of its
# netlist, then the top with that model standing for every core
SPLIT_DIR := $(SYNTH_DIR)/split
SPLIT_CORES := $(patsubst NUM_CORES=%,%,$(filter NUM_CORES=%,$(BUILD_DEFAULT)))

.PHONY: synth-split
synth-split: $(LINT_DIR)/top.f
	$(call synth_capped,msw_core,$(BUILD_DEFAULT) CORE_INDEX=0,$(LINT_DIR)/top.f,$(SPLIT_DIR)/core,syn/msw.sdc)
	@mkdir -p $(SPLIT_DIR)/model
	export MODEL_NETLIST=$(SPLIT_DIR)/core/netlist.v MODEL_LIB=$(SPLIT_DIR)/model/msw_core.lib && \
	  $(call timing_capped,syn/core_model.tcl) > $(SPLIT_DIR)/model/timing.log 2>&1 \
	  || { tail -20 $(SPLIT_DIR)/model/timing.log; exit 1; }
	@grep "^core timing" $(SPLIT_DIR)/model/timing.log
	syn/model_wrapper.py $(SPLIT_DIR)/core/netlist.v $(SPLIT_DIR)/model/wrapper.v
	export MODEL_WRAPPER=$(SPLIT_DIR)/model/wrapper.v MODEL_LIB=$(SPLIT_DIR)/model/msw_core.lib && \
	  $(call timing_capped,syn/model_fit.tcl) > $(SPLIT_DIR)/model/fit.log 2>&1 \
	  || { tail -20 $(SPLIT_DIR)/model/fit.log; exit 1; }
	export SYNTH_MODELS=$(SPLIT_DIR)/model/msw_core.lib && \
	  $(call synth_capped,msw_top,$(BUILD_DEFAULT),$(LINT_DIR)/top.f,$(SPLIT_DIR)/top,syn/msw.sdc)
	export TOP_NETLIST=$(SPLIT_DIR)/top/netlist.v MODEL_LIB=$(SPLIT_DIR)/model/msw_core.lib && \
	  $(call timing_capped,syn/split_check.tcl) > $(SPLIT_DIR)/top/timing.log 2>&1 \
	  || { tail -20 $(SPLIT_DIR)/top/timing.log; exit 1; }
	@syn/split_summary.py $(SPLIT_DIR) $(SPLIT_CORES)

$(LINT_DIR)/all.f: FORCE
	@mkdir -p $(@D)
	@scripts/filelist.sh $(BASE_LISTS) $(filter-out rtl/top/top.f $(BASE_LISTS),$(wildcard rtl/*/*.f)) \
	  $(wildcard rtl/top/top.f) > $@

clean:
	rm -rf $(BUILD_DIR)
