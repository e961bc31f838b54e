# C++ build of one coverage model, read after the makefile that Verilator writes into
# the model folder; COV_RUNTIME names the folder of the shared runtime objects

# Verilator's output files, one a class (--output-groups 0), gathered into larger units
include model_groups.mk

model_groups.mk: $(VM_PREFIX)_classes.mk
	awk -v fast="$(VM_CLASSES_FAST) $(VM_SUPPORT_FAST)" -v slow="$(VM_CLASSES_SLOW) $(VM_SUPPORT_SLOW)" \
	  -f $(COV_GROUPS_AWK) > $@.tmp && mv $@.tmp $@

# design code optimized and the testbench processes not; the optimized objects are linked
# first, so that the library templates that every unit instantiates come from them
ifneq ($(COV_HOT),)
$(COV_HOT:=.o): %.o: %.cpp $(VK_PCH_H).fast.gch
	$(CXX) $(OPT_FAST) $(CXXFLAGS) $(CPPFLAGS) $(VK_PCH_I_FAST) -c $<
endif

# one precompiled header serves both kinds when they share their flags
cov_pch := $(if $(filter $(OPT_FAST),$(OPT_SLOW)),fast,slow)

ifneq ($(strip $(COV_COLD) $(COV_SLOW)),)
$(COV_COLD:=.o) $(COV_SLOW:=.o): %.o: %.cpp $(VK_PCH_H).$(cov_pch).gch
	$(CXX) $(OPT_SLOW) $(CXXFLAGS) $(CPPFLAGS) $(if $(filter fast,$(cov_pch)),$(VK_PCH_I_FAST),$(VK_PCH_I_SLOW)) -c $<
endif

# the runtime must have been compiled with this model's flags
cov_runtime_flags = $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS)

model: $(COV_HOT:=.o) $(COV_COLD:=.o) $(COV_SLOW:=.o)
	@echo "$(strip $(cov_runtime_flags))" | cmp -s - $(COV_RUNTIME)/runtime_flags \
	  || { echo "the runtime in $(COV_RUNTIME) was built with other flags"; exit 1; }
	$(LINK) $(LDFLAGS) $^ $(addprefix $(COV_RUNTIME)/,$(VK_GLOBAL_OBJS)) $(LOADLIBES) $(LDLIBS) $(LIBS) -o $@

# runtime library, built once for every model of the same Verilator options
COV_RUNTIME_NAMES := verilated verilated_cov verilated_covergroup verilated_timing verilated_threads \
  verilated_random

runtime: $(COV_RUNTIME_NAMES:=.o)
	echo "$(strip $(cov_runtime_flags))" > runtime_flags

$(COV_RUNTIME_NAMES:=.o): %.o: $(VERILATOR_ROOT)/include/%.cpp
	$(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<

.PHONY: runtime
