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
	$(call synth_capped,$(call pnr_top,$*),$(call pnr_params,$*),$(LINT_DIR)/all.f,$(PNR_DIR)/$*/synth,pnr/constraint.sdc)
	$(call pnr_flow_cmd,pnr/$*/config.mk,$(PNR_DIR)/$*,$(PNR_CORES)) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/$*/flow.log; exit 1; }
	@pnr/check_reports.py $(PNR_DIR)/$* pnr/$*/config.mk

# report check of runs already made
pnr-check:
	@failed=""; for run in $(PNR_RUNS); do \
	  pnr/check_reports.py $(PNR_DIR)/$$run pnr/$$run/config.mk || failed="$$failed $$run"; done; \
	[ -z "$$failed" ] || { echo "pnr check failed:$$failed"; exit 1; }

# cells, register bits and macros per unit for the default build and for 4
# cores of 16 PEs with 32 KiB stores, from one synthesis per unit and build
TABLE_DIR := $(BUILD_DIR)/synth/table
TABLE_BUILDS := default four
TABLE_BUILD_LABELS := default:default,four:4 cores
TABLE_SIZE.default := 16 64 128
TABLE_SIZE.four := 4 16 32
TABLE_UNITS := pe lane_array pass_ctrl tb_store tb_walk ring_stop sbuf dma sched host_if ras
TABLE_LABELS := pe:PE lane_array:"Lane array" pass_ctrl:"Pass controller, with the lane array" \
  tb_store:"Traceback store" tb_walk:Walker ring_stop:"Ring stop" sbuf:"Shared buffer" dma:DMA \
  sched:Scheduler host_if:"Host interface" ras:RAS
TABLE_TOP.pe := msw_pe
TABLE_TOP.lane_array := msw_lane_array
TABLE_TOP.pass_ctrl := msw_pass_ctrl
TABLE_TOP.tb_store := msw_tb_store
TABLE_TOP.tb_walk := msw_tb_walk
TABLE_TOP.ring_stop := msw_ring_stop
TABLE_TOP.sbuf := msw_sbuf
TABLE_TOP.dma := msw_dma
TABLE_TOP.sched := msw_sched
TABLE_TOP.host_if := msw_host_if
TABLE_TOP.ras := msw_ras
# C cores, P PEs a core, K KiB a store
TABLE_PARAMS.lane_array := PES=P
TABLE_PARAMS.pass_ctrl := NUM_CORES=C PES=P
TABLE_PARAMS.tb_store := PES=P TB_STORE_KIB=K
TABLE_PARAMS.tb_walk := NUM_CORES=C PES=P TB_STORE_KIB=K
TABLE_PARAMS.ring_stop := NUM_CORES=C
TABLE_PARAMS.sbuf := NUM_CORES=C
TABLE_PARAMS.dma := NUM_CORES=C PES_PER_CORE=P
TABLE_PARAMS.sched := NUM_CORES=C PES_PER_CORE=P
TABLE_PARAMS.host_if := NUM_CORES=C PES_PER_CORE=P TB_STORE_KIB=K
TABLE_PARAMS.ras := NUM_CORES=C
table_params = $(foreach p,$(TABLE_PARAMS.$(1)),$(firstword $(subst =, ,$(p)))=$(word \
  $(if $(findstring =C,$(p)),1,$(if $(findstring =P,$(p)),2,3)),$(TABLE_SIZE.$(2))))

.PHONY: synth-table synth-table-print
synth-table: $(LINT_DIR)/all.f
	@for build in $(TABLE_BUILDS); do for unit in $(TABLE_UNITS); do \
	  $(MAKE) --no-print-directory $(TABLE_DIR)/$$build/$$unit/cells.txt || true; done; done
	@$(MAKE) --no-print-directory synth-table-print

synth-table-print:
	@syn/unit_table.py $(TABLE_DIR) "$(TABLE_BUILD_LABELS)" $(TABLE_LABELS)

$(TABLE_DIR)/%/cells.txt: FORCE
	$(call synth_capped,$(TABLE_TOP.$(notdir $*)),$(call table_params,$(notdir $*),$(patsubst %/,%,$(dir $*))),$(LINT_DIR)/all.f,$(@D),syn/msw.sdc)

# equivalence of each routed netlist to its RTL
.PHONY: pnr-equiv
pnr-equiv:
	@failed=""; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-equiv-$$run || failed="$$failed $$run"; done; \
	[ -z "$$failed" ] && echo "equivalence passed: $(PNR_RUNS)" || { echo "equivalence failed:$$failed"; exit 1; }

pnr-equiv-%: $(LINT_DIR)/all.f
	@echo "equivalence of the routed $*"
	@$(call equiv_cmd,$(call pnr_top,$*),$(call pnr_params,$*),$(LINT_DIR)/all.f,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/synth/stages,$(PNR_DIR)/$*/equiv)

# the synthesized netlist of the small build in simulation, outside CI
GATE_DIR := $(BUILD_DIR)/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TESTS ?= smoke

.PHONY: gate-netlist gate-reset gate-test
gate-netlist: $(LINT_DIR)/top.f
	$(call synth_capped,msw_top,$(BUILD_SMALL),$(LINT_DIR)/top.f,$(GATE_DIR)/synth,syn/msw.sdc)

$(GATE_DIR)/synth/netlist.v:
	@echo "no netlist of the small build: run make gate-netlist"; exit 1

$(GATE_DIR)/cells.f: FORCE
	@mkdir -p $(@D)
	@ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v > $@

# start from X, hold reset, then check that every handshake output and the interrupt are known
gate-reset: $(GATE_DIR)/synth/netlist.v $(GATE_DIR)/cells.f
	@mkdir -p $(GATE_DIR)/reset
	@printf "%s\n" rtl/pkg/msw_pkg.sv -f $(GATE_DIR)/cells.f $(LINT_MODEL) $(GATE_DIR)/synth/netlist.v \
	  pnr/gate/tb_reset_x.sv > $(GATE_DIR)/reset/files.f
	@$(call gate_sim_cmd,$(GATE_DIR)/reset/files.f,tb_reset_x) > $(GATE_DIR)/reset/sim.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/reset/sim.log; echo "gate-reset failed"; exit 1; }
	@grep -q "^PASS" $(GATE_DIR)/reset/sim.log || { tail -20 $(GATE_DIR)/reset/sim.log; echo "gate-reset failed"; exit 1; }
	@grep "^PASS" $(GATE_DIR)/reset/sim.log

# top-level tests on the netlist, without the bound checkers and the RTL-only fault injection
gate-test: $(GATE_DIR)/synth/netlist.v $(GATE_DIR)/cells.f
	@mkdir -p $(GATE_DIR)/test
	@printf "%s\n" rtl/pkg/msw_pkg.sv -f $(GATE_DIR)/cells.f $(LINT_MODEL) $(GATE_DIR)/synth/netlist.v \
	  dv/ref/msw_ref_pkg.sv +incdir+dv/top +incdir+dv/common dv/common/msw_reg_map_pkg.sv \
	  dv/common/msw_axil_host.sv dv/common/msw_axi_mem.sv dv/top/tb_top.sv > $(GATE_DIR)/test/files.f
	@failed=""; for test in $(GATE_TESTS); do \
	  $(call gate_sim_cmd,$(GATE_DIR)/test/files.f,tb_top,$(BUILD_SMALL),MSW_GATE_LEVEL,+test=$$test) \
	    > $(GATE_DIR)/test/$$test.log 2>&1 && grep -q "^TEST top_$$test PASS" $(GATE_DIR)/test/$$test.log \
	    || failed="$$failed $$test"; done; \
	[ -z "$$failed" ] && echo "gate-level tests passed: $(GATE_TESTS)" \
	  || { echo "gate-level tests failed:$$failed (logs in $(GATE_DIR)/test)"; exit 1; }
