COV_DIR := $(BUILD_DIR)/coverage
COV_GOAL ?= 90
COV_TIMEOUT ?= 1800
COV_BUILD_TIMEOUT ?= 2400
COV_EXCLUSIONS := coverage/exclusions.txt
COV_UNCOVERED_BENCHES := coverage/benches.txt

# reason for a listed shortfall, empty while the goal must be met
COVERAGE_KNOWN_MISS ?=

COV_VERILATOR := verilator

# threads of one Verilator build, while the make job count sets how many builds run at once
COV_BUILD_JOBS ?= $(JOBS)

# Compile the model without optimization. A testbench's initial blocks become one
# coroutine of up to 100k lines of C++, which builds about nine times slower at -O1,
# while the tests themselves run for seconds.
COV_VFLAGS := --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --quiet-exit -j $(COV_BUILD_JOBS) coverage/coverage.vlt \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# the inventory build gives every module of the top level its points, hit or not
COV_INVENTORY_TOP := msw_top
COV_INVENTORY_LIST := rtl/top/top.f

# the top-level tests share one bench at a reduced build, whatever build their arguments set
COV_TOP_BENCH := tb_top
COV_TOP_BUILD ?= NUM_CORES=4 PES_PER_CORE=16 TB_STORE_KIB=32

# cover points of the test plan, bound into the units of every bench
COV_COVER_LIST := dv/cover/cover.f
COV_COVER_WAIVERS := coverage/cover_points.txt

# bench of one test: top plus the parameters its arguments set
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_args = $(subst -G ,-G,$($(1).args))
cov_top_params = $(if $(filter $(COV_TOP_BENCH),$($(1).top)),$(addprefix -G,$(COV_TOP_BUILD)))
cov_params = $(or $(call cov_top_params,$(1)),$(filter -G%,$(call cov_args,$(1))))
cov_plusargs = $(filter +%,$(call cov_args,$(1)))
cov_bench = $(subst $(cov_space),,$($(1).top)$(foreach p,$(strip $(call cov_params,$(1))),_$(subst =,,$(patsubst -G%,%,$(p)))))

define cov_add_bench
COV_FILES.$(1) := $(2)
COV_TOP.$(1) := $(3)
COV_PARAMS.$(1) := $(4)
endef

cov_check_bench = $(if $(filter-out $(COV_FILES.$(1)),$(2)), \
  $(error coverage bench $(1) is built from $(COV_FILES.$(1)) and $(2)))

$(foreach t,$(TESTS),$(eval COV_BENCH.$(t) := $(call cov_bench,$(t))) \
  $(if $(COV_TOP.$(COV_BENCH.$(t))), \
    $(call cov_check_bench,$(COV_BENCH.$(t)),$($(t).files)), \
    $(eval $(call cov_add_bench,$(COV_BENCH.$(t)),$($(t).files),$($(t).top),$(call cov_params,$(t))))))

# benches and tests listed as not covered are not built, their reason is reported instead
COV_LISTED := $(shell awk '!/^[[:space:]]*\#/ && NF > 1 { print $$1 }' $(COV_UNCOVERED_BENCHES))
COV_RUN := $(foreach t,$(TESTS),$(if $(filter $(COV_LISTED),$(t) $(COV_BENCH.$(t))),,$(t)))
COV_RUN_TOP := $(foreach t,$(COV_RUN),$(if $(filter $(COV_TOP_BENCH),$($(t).top)),$(t)))
COV_TOP_RESULTS := $(foreach t,$(COV_RUN_TOP),$(COV_DIR)/run/$(t)/result)
COV_UNIT_RESULTS := $(foreach t,$(filter-out $(COV_RUN_TOP),$(COV_RUN)),$(COV_DIR)/run/$(t)/result)
COV_SKIPS := $(foreach t,$(TESTS),$(if $(filter $(COV_LISTED),$(t) $(COV_BENCH.$(t))),$(COV_DIR)/run/$(t)/bench))
COV_INVENTORY := $(if $(wildcard $(COV_INVENTORY_LIST)),$(COV_DIR)/inventory/result)

.PHONY: coverage coverage-top coverage-units

coverage:
	@rm -rf $(COV_DIR)/run $(COV_DIR)/inventory $(COV_DIR)/*/built
	@$(MAKE) --no-print-directory -k -j$(JOBS) coverage-top coverage-units || true
	@scripts/coverage_report.sh $(COV_DIR) "$(TESTS)" "$(KNOWN_ISSUES)" $(COV_GOAL) "$(COVERAGE_KNOWN_MISS)" \
	  $(COV_EXCLUSIONS) $(COV_UNCOVERED_BENCHES) $(COV_COVER_WAIVERS)

# The top-level bench and its tests have a make of their own, which shares the job slots.
# In one make they waited behind every unit goal, because make starts the goals in list
# order and comes back to a goal whose bench was still building only at the end.
coverage-top:
	$(if $(COV_TOP_RESULTS),+@$(MAKE) --no-print-directory -k $(COV_TOP_RESULTS) || true,@:)

coverage-units:
	$(if $(strip $(COV_UNIT_RESULTS) $(COV_SKIPS) $(COV_INVENTORY)),+@$(MAKE) --no-print-directory -k \
	  $(COV_UNIT_RESULTS) $(COV_SKIPS) $(COV_INVENTORY) || true,@:)

# one build per bench, its status kept for the report
$(COV_DIR)/%/built:
	@mkdir -p $(@D)
	@echo "coverage build $*"
	@scripts/filelist.sh $(COV_FILES.$*) $(COV_COVER_LIST) > $(@D)/files.f
	@TIMEFORMAT="%R %U %S"; { time timeout $(COV_BUILD_TIMEOUT) $(COV_VERILATOR) $(COV_VFLAGS) -f $(@D)/files.f \
	  --top-module $(COV_TOP.$*) $(COV_PARAMS.$*) --Mdir $(@D)/obj -o sim > $(@D)/build.log 2>&1; } 2> $(@D)/build_time; \
	  echo $$? > $(@D)/build_code
	@touch $@

$(foreach t,$(TESTS),$(eval $(COV_DIR)/run/$(t)/result: $(COV_DIR)/$(COV_BENCH.$(t))/built))

# tests run in their own folder, like the simulator's, so that relative paths resolve
$(COV_DIR)/run/%/result:
	@mkdir -p $(@D)
	@for d in *; do [ $$d = $(BUILD_DIR) ] || ln -sfn ../../../../$$d $(@D)/$$d; done
	@echo $(COV_BENCH.$*) > $(@D)/bench
	@if [ "$$(cat $(COV_DIR)/$(COV_BENCH.$*)/build_code)" = 0 ]; then \
	  echo "coverage run $*"; \
	  cd $(@D) && { TIMEFORMAT="%R %U %S"; { time timeout $(COV_TIMEOUT) ../../$(COV_BENCH.$*)/obj/sim \
	    $(call cov_plusargs,$*) +verilator+seed+$(or $($*.seed),1) > sim.log 2>&1; } 2> run_time; echo $$? > exit_code; }; \
	else echo build > $(@D)/exit_code; fi
	@touch $@

# every module of the top level at the small build, run for no cycles
$(COV_DIR)/inventory/result:
	@mkdir -p $(@D)
	@echo "coverage inventory $(COV_INVENTORY_TOP)"
	@scripts/filelist.sh $(COV_INVENTORY_LIST) $(COV_COVER_LIST) > $(@D)/all.f
	@timeout $(COV_BUILD_TIMEOUT) $(COV_VERILATOR) $(COV_VFLAGS) -f $(@D)/all.f $(LINT_MODEL) \
	  --top-module $(COV_INVENTORY_TOP) $(foreach p,$(BUILD_SMALL),-G$(p)) \
	  --Mdir $(@D)/obj -o sim > $(@D)/build.log 2>&1 \
	  && (cd $(@D) && timeout 60 obj/sim > sim.log 2>&1); echo $$? > $(@D)/exit_code
	@touch $@

# a listed test is not run; its bench name lets the report find the listing
$(COV_DIR)/run/%/bench:
	@mkdir -p $(@D)
	@echo $(COV_BENCH.$*) > $@
