# simulator
SIM := poppy sim
# make runs one test a job slot, so each simulation keeps to one thread
SIM_FLAGS := --threads 1
SIM_TIMEOUT ?= 900

# With --threads 1 poppy still keeps a second thread busy whenever a second processor is free,
# which doubled a test's processor time and did not shorten it (top_smoke on two processors:
# 17.7 s of wall time and 32 s of processor time; held to one: 15.7 s and 15.6 s), so each
# simulation is held to one processor of its own ($(ONE_CPU) from the Makefile)
# $(call sim_cmd,file list,top,seed,plusargs[,module started from a random state])
sim_cmd = $(ONE_CPU) timeout $(SIM_TIMEOUT) $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) \
  $(if $(5),--two-state=random:$(3) --two-state-module $(5)) $(4)

# elaboration checks by the synthesis front end
ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches $(foreach m,$(RAM_MACROS),--blackbox $(m) --ours dv/models/$(m).sv)

# $(call elab_cmd,top,NAME=VALUE list,file list)
elab_cmd = $(ELAB) --top $(1) $(ELAB_FLAGS) $(foreach p,$(2),-G $(p)) -f $(3)

# synthesis, one top per call
SYNTH_SCRIPT := tools/synth.sh

# $(call synth_cmd,top,NAME=VALUE list,file list,output folder)
synth_cmd = $(SYNTH_SCRIPT) $(1) "$(2)" $(3) $(4)

TEAM_TOOLS := poppy gatesyn laypnr eqcheck

.PHONY: check-tools tool-versions
check-tools:
	@for t in $(TEAM_TOOLS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t (see tools/README.rst)"; exit 1; }; \
	done

tool-versions:
	@for t in $(TEAM_TOOLS); do $$t --version 2>&1 | head -1; done

# synthesis runs niced and under a memory cap (KiB of virtual memory)
SYNTH_MEM_KIB ?= 12000000
export SYNTH_THREADS ?= 2

# $(call synth_capped,top,NAME=VALUE list,file list,output folder,SDC)
synth_capped = (ulimit -v $(SYNTH_MEM_KIB) && SYNTH_SDC=$(5) nice -n 10 $(SYNTH_SCRIPT) $(1) "$(2)" $(3) $(4))

# static timing of a netlist by the router's timing engine, niced and under the synthesis memory cap
TIMING := laypnr

# $(call timing_capped,script)
timing_capped = (ulimit -v $(SYNTH_MEM_KIB) && nice -n 10 $(TIMING) -no_splash -threads $(SYNTH_THREADS) -exit $(1))

# place and route by the stock flow, with the team's router in place of openroad
ROUTER := laypnr
FLOW_MAKEFILE = $(FLOW_HOME)/Makefile

# $(call pnr_flow_cmd,config.mk,work folder,cores)
pnr_flow_cmd = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -f $(FLOW_MAKEFILE) \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) NUM_CORES=$(3) \
  OPENROAD_EXE=$$(command -v $(ROUTER))

# equivalence of a netlist to the RTL
EQUIV_SCRIPT := tools/equiv.sh

# $(call equiv_cmd,top,NAME=VALUE list,file list,netlist,synthesis stages,work folder)
equiv_cmd = nice -n 10 $(EQUIV_SCRIPT) $(1) "$(2)" $(3) $(4) $(5) $(6)

# gate-level simulation without timing checks, from X
# $(call gate_sim_cmd,file list,top,NAME=VALUE list,defines,plusargs)
gate_sim_cmd = timeout $(GATE_SIM_TIMEOUT) $(SIM) $(SIM_FLAGS) -nospecify -f $(1) --top $(2) --seed 1 \
  $(foreach p,$(3),-G $(p)) $(foreach d,$(4),-D $(d)) $(5)
GATE_SIM_TIMEOUT ?= 3600
