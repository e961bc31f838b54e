COV_DIR := $(BUILD_DIR)/coverage
COV_GOAL ?= 90
COV_TIMEOUT ?= 1800
COV_BUILD_TIMEOUT ?= 2400
COV_EXCLUSIONS := coverage/exclusions.txt
COV_UNCOVERED_BENCHES := coverage/benches.txt

# reason for a listed shortfall, empty while the goal must be met
COVERAGE_KNOWN_MISS ?=

COV_VERILATOR := verilator

# Verilator writes the model's C++ one file a class, and coverage/model.mk compiles it
COV_VFLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --quiet-exit --output-groups 0 coverage/coverage.vlt

# The testbench's processes stay at -O0, because a top-level test's process is one coroutine
# of up to 100k lines of C++ that builds about twelve times slower at -O1. The design code
# is optimized in the benches whose runs take longer than the build (COV_OPTIMIZED).
COV_OPT_DESIGN := -O1
COV_OPT_TESTBENCH := -O0
COV_OPT_RUNTIME := -O1
COV_OPTIMIZED ?= tb_top%

# $(call cov_model_make,model folder,top,goal,design optimization)
cov_model_make = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk -f $(CURDIR)/coverage/model.mk \
  COV_GROUPS_AWK=$(CURDIR)/coverage/model_groups.awk COV_RUNTIME=$(CURDIR)/$(COV_DIR)/runtime/obj \
  OPT_FAST=$(4) OPT_SLOW=$(COV_OPT_TESTBENCH) OPT_GLOBAL=$(COV_OPT_RUNTIME) $(3)
cov_opt = $(if $(filter $(COV_OPTIMIZED),$(1)),$(COV_OPT_DESIGN),$(COV_OPT_TESTBENCH))

# The top-level tests share one bench at a reduced build, whatever build their arguments set.
# A test that needs another build names it in COV_BUILD.<test> (NAME=VALUE list) in its
# tests.mk, and gets a bench of that build.
COV_TOP_BENCH := tb_top
COV_TOP_BUILD ?= NUM_CORES=4 PES_PER_CORE=16 TB_STORE_KIB=32

# cover points of the test plan, bound into the units of every bench
COV_COVER_LIST := dv/cover/cover.f
COV_COVER_WAIVERS := coverage/cover_points.txt

# bench of one test: top plus the parameters its arguments set
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_args = $(subst -G ,-G,$($(1).args))
cov_top_params = $(if $(filter $(COV_TOP_BENCH),$($(1).top)),$(addprefix -G,$(or $(COV_BUILD.$(1)),$(COV_TOP_BUILD))))
cov_params = $(or $(call cov_top_params,$(1)),$(filter -G%,$(call cov_args,$(1))))
cov_plusargs = $(filter-out +define+%,$(filter +%,$(call cov_args,$(1))))
cov_defines = $(filter +define+%,$(call cov_args,$(1)))
cov_bench = $(subst $(cov_space),,$($(1).top)$(foreach p,$(strip $(call cov_params,$(1))),_$(subst =,,$(patsubst -G%,%,$(p)))))

define cov_add_bench
COV_FILES.$(1) := $(2)
COV_TOP.$(1) := $(3)
COV_PARAMS.$(1) := $(4)
endef

cov_check_bench = $(if $(filter-out $(COV_FILES.$(1)),$(2)), \
  $(error coverage bench $(1) is built from $(COV_FILES.$(1)) and $(2)))

# a define that a test sets is compiled into its whole bench, so it may only add code
$(foreach t,$(TESTS),$(eval COV_BENCH.$(t) := $(call cov_bench,$(t))) \
  $(if $(COV_TOP.$(COV_BENCH.$(t))), \
    $(call cov_check_bench,$(COV_BENCH.$(t)),$($(t).files)), \
    $(eval $(call cov_add_bench,$(COV_BENCH.$(t)),$($(t).files),$($(t).top),$(call cov_params,$(t))))) \
  $(eval COV_DEFINES.$(COV_BENCH.$(t)) := $(sort $(COV_DEFINES.$(COV_BENCH.$(t))) $(call cov_defines,$(t)))))

# benches to run (a % stands for any text); every bench by default
COV_BENCHES ?= %
COV_TESTS := $(foreach t,$(TESTS),$(if $(filter $(COV_BENCHES),$(COV_BENCH.$(t))),$(t)))
COV_OUTSIDE := $(filter-out $(COV_TESTS),$(TESTS))

# benches and tests listed as not covered are not built, their reason is reported instead
COV_LISTED := $(shell awk '!/^[[:space:]]*\#/ && NF > 1 { print $$1 }' $(COV_UNCOVERED_BENCHES))
COV_RUN := $(foreach t,$(filter $(COV_TESTS),$(TEST_ORDER)),$(if $(filter $(COV_LISTED),$(t) $(COV_BENCH.$(t))),,$(t)))
COV_RUN_TOP := $(foreach t,$(COV_RUN),$(if $(filter $(COV_TOP_BENCH),$($(t).top)),$(t)))
COV_TOP_RESULTS := $(foreach t,$(COV_RUN_TOP),$(COV_DIR)/run/$(t)/result)
COV_UNIT_RESULTS := $(foreach t,$(filter-out $(COV_RUN_TOP),$(COV_RUN)),$(COV_DIR)/run/$(t)/result)
COV_SKIPS := $(foreach t,$(COV_TESTS),$(if $(filter $(COV_LISTED),$(t) $(COV_BENCH.$(t))),$(COV_DIR)/run/$(t)/bench))
COV_RUNTIME := $(COV_DIR)/runtime/built

# CI runs the unit benches that hit a cover point no other unit bench hits, with every test of
# each, but for tb_lane_core_16, whose build alone took about 1,000 processor seconds and 9 GB:
# its two tests only repeat tb_lane_core's at 16 cores, for the groups of 8 and 16 cores. The
# top-level tests, which run in make test, and every other bench are measured by make coverage
# alone, and the CI run takes the cover points that only they hit from its own list.
COV_CI_BENCHES := tb_host tb_ring tb_lane_core tb_dma tb_walk tb_common_ram \
  tb_common_store_read tb_sbuf tb_tbcode_64_store64
COV_CI_COVER_WAIVERS := coverage/cover_points_ci.txt

.PHONY: coverage coverage-ci coverage-top coverage-units

coverage:
	@rm -rf $(COV_DIR)/run $(COV_DIR)/*/built
	@$(MAKE) --no-print-directory -k $(make_jobs) coverage-top coverage-units || true
	@$(if $(COV_OUTSIDE),echo "not run here because their benches are outside COV_BENCHES \
	  ($(words $(COV_OUTSIDE)) tests; make coverage runs them): $(COV_OUTSIDE)",:)
	@scripts/coverage_report.sh $(COV_DIR) "$(COV_TESTS)" "$(KNOWN_ISSUES)" $(COV_GOAL) "$(COVERAGE_KNOWN_MISS)" \
	  $(COV_EXCLUSIONS) $(COV_UNCOVERED_BENCHES) $(COV_COVER_WAIVERS)

coverage-ci:
	@mkdir -p $(COV_DIR)
	@cat $(COV_COVER_WAIVERS) $(COV_CI_COVER_WAIVERS) > $(COV_DIR)/cover_points_ci.txt
	@$(MAKE) --no-print-directory coverage COV_BENCHES="$(COV_CI_BENCHES)" COV_COVER_WAIVERS=$(COV_DIR)/cover_points_ci.txt

# The top-level bench and its tests have a make of their own, which shares the job slots.
# In one make they waited behind every unit goal, because make starts the goals in list
# order and comes back to a goal whose bench was still building only at the end.
coverage-top: $(COV_RUNTIME)
	$(if $(COV_TOP_RESULTS),+@$(MAKE) --no-print-directory -k $(COV_TOP_RESULTS) || true,@:)

coverage-units: $(COV_RUNTIME)
	$(if $(strip $(COV_UNIT_RESULTS) $(COV_SKIPS)),+@$(MAKE) --no-print-directory -k \
	  $(COV_UNIT_RESULTS) $(COV_SKIPS) || true,@:)

# Verilator's runtime library, compiled once for all benches from a model of one delay
$(COV_RUNTIME): coverage/model.mk
	@rm -rf $(@D)/obj && mkdir -p $(@D)
	@echo "coverage runtime"
	@printf 'module coverage_runtime;\n  initial #1 $$finish;\nendmodule\n' > $(@D)/coverage_runtime.sv
	+@{ $(COV_VERILATOR) $(COV_VFLAGS) $(@D)/coverage_runtime.sv --top-module coverage_runtime --Mdir $(@D)/obj \
	  && $(call cov_model_make,$(@D)/obj,coverage_runtime,runtime,$(COV_OPT_RUNTIME)); } > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }
	@touch $@

# one build per bench, its status kept for the report
$(COV_DIR)/%/built: $(COV_RUNTIME)
	@mkdir -p $(@D)
	@echo "coverage build $*"
	@rm -rf $(@D)/obj
	@scripts/filelist.sh $(COV_FILES.$*) $(COV_COVER_LIST) > $(@D)/files.f
	+@TIMEFORMAT="%R %U %S"; { time timeout $(COV_BUILD_TIMEOUT) sh -c '$(COV_VERILATOR) $(COV_VFLAGS) -f $(@D)/files.f \
	  --top-module $(COV_TOP.$*) $(COV_PARAMS.$*) $(COV_DEFINES.$*) --Mdir $(@D)/obj \
	  && $(call cov_model_make,$(@D)/obj,$(COV_TOP.$*),model,$(call cov_opt,$*))' > $(@D)/build.log 2>&1; } \
	  2> $(@D)/build_time; echo $$? > $(@D)/build_code
	@touch $@

$(foreach t,$(TESTS),$(eval $(COV_DIR)/run/$(t)/result: $(COV_DIR)/$(COV_BENCH.$(t))/built))

# tests run in their own folder, like the simulator's, so that relative paths resolve
$(COV_DIR)/run/%/result:
	@mkdir -p $(@D)
	@for d in *; do [ $$d = $(BUILD_DIR) ] || ln -sfn ../../../../$$d $(@D)/$$d; done
	@echo $(COV_BENCH.$*) > $(@D)/bench
	@if [ "$$(cat $(COV_DIR)/$(COV_BENCH.$*)/build_code)" = 0 ]; then \
	  echo "coverage run $*"; \
	  cd $(@D) && { TIMEFORMAT="%R %U %S"; { time timeout $(COV_TIMEOUT) ../../$(COV_BENCH.$*)/obj/model \
	    $(call cov_plusargs,$*) +verilator+seed+$(or $($*.seed),1) > sim.log 2>&1; } 2> run_time; echo $$? > exit_code; }; \
	else echo build > $(@D)/exit_code; fi
	@touch $@

# a listed test is not run; its bench name lets the report find the listing
$(COV_DIR)/run/%/bench:
	@mkdir -p $(@D)
	@echo $(COV_BENCH.$*) > $@
