# simulator
SIM := poppy sim
SIM_FLAGS :=
SIM_TIMEOUT ?= 900

# $(call sim_cmd,file list,top,seed,plusargs[,module started from a random state])
sim_cmd = timeout $(SIM_TIMEOUT) $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) \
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
