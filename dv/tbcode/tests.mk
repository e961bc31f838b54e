# compression of the traceback store, one test per PE count and band, three modes each
TBCODE_PES := 16 32 64
TBCODE_BANDS := 128 256 1024
TBCODE_TESTS := $(foreach p,$(TBCODE_PES),$(foreach b,$(TBCODE_BANDS),tbcode_$(p)_$(b)))

# a 1,024-column band of 1,000-base queries overflows one core's store, so that band uses 500 bases
tbcode_query = $(if $(filter 1024,$(1)),500,1000)

$(foreach p,$(TBCODE_PES),$(foreach b,$(TBCODE_BANDS), \
  $(call msw_test,tbcode_$(p)_$(b),dv/tbcode/tbcode.f,tb_tbcode_$(p), \
    +query=$(call tbcode_query,$(b)) +flank=100 +width=$(b) +pairs=2 +name=tbcode_$(p)_$(b),1)))

# 300-base queries in a 1,024-column window on one core, the shape of the one-core jobs
TBCODE_SHORT_TESTS := $(foreach p,$(TBCODE_PES),tbcode_$(p)_1024_300)
$(foreach p,$(TBCODE_PES),$(call msw_test,tbcode_$(p)_1024_300,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
  +query=300 +flank=100 +width=1024 +pairs=2 +name=tbcode_$(p)_1024_300,1))

# 1,000-base queries in a 1,024-column band, on the two cores of a group that hold them
TBCODE_GROUP_TESTS := $(foreach p,$(TBCODE_PES),tbcode_$(p)_1024_two)
$(foreach p,$(TBCODE_PES),$(call msw_test,tbcode_$(p)_1024_two,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
  +query=1000 +flank=100 +width=1024 +pairs=2 +group_log2=1 +name=tbcode_$(p)_1024_two,1))

# adaptive bands of a shift of 16 on drifting pairs: one core at 1,024 columns and groups of two
# and four cores at 128 and 256 columns
TBCODE_BAND_TESTS := $(foreach p,$(TBCODE_PES),tbcode_band_$(p)_1024 tbcode_band_$(p)_128_four tbcode_band_$(p)_256_two)
$(foreach p,$(TBCODE_PES),$(call msw_test,tbcode_band_$(p)_1024,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
  +query=500 +flank=100 +width=1024 +pairs=1 +shift=16 +name=tbcode_band_$(p)_1024,31))
$(foreach p,$(TBCODE_PES),$(call msw_test,tbcode_band_$(p)_128_four,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
  +query=1000 +flank=100 +width=128 +pairs=1 +shift=16 +group_log2=2 +name=tbcode_band_$(p)_128_four,32))
$(foreach p,$(TBCODE_PES),$(call msw_test,tbcode_band_$(p)_256_two,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
  +query=1000 +flank=100 +width=256 +pairs=1 +shift=16 +group_log2=1 +name=tbcode_band_$(p)_256_two,33))

# adaptive bands of a shift of 16 and of 32 on the pairs, sizes and seeds of the static cases above
TBCODE_SHIFTS := 16 32
TBCODE_SHIFT_SHAPES := 128 256 1024 1024_300 1024_two
tbcode_shape_args = $(strip \
  $(if $(filter 1024_300,$(1)),+query=300 +width=1024, \
  $(if $(filter 1024_two,$(1)),+query=1000 +width=1024 +group_log2=1, \
  +query=$(call tbcode_query,$(1)) +width=$(1))))
TBCODE_SHIFT_TESTS := $(foreach s,$(TBCODE_SHIFTS),$(foreach p,$(TBCODE_PES), \
  $(foreach b,$(TBCODE_SHIFT_SHAPES),tbcode_shift$(s)_$(p)_$(b))))
$(foreach s,$(TBCODE_SHIFTS),$(foreach p,$(TBCODE_PES),$(foreach b,$(TBCODE_SHIFT_SHAPES), \
  $(call msw_test,tbcode_shift$(s)_$(p)_$(b),dv/tbcode/tbcode.f,tb_tbcode_$(p), \
    $(call tbcode_shape_args,$(b)) +flank=100 +pairs=2 +shift=$(s) +drifting=0 \
    +name=tbcode_shift$(s)_$(p)_$(b),1))))

# the store exceeds half the raw bits on the heaviest drifts, see the known issues
KNOWN_ISSUES += tbcode_band_16_1024 tbcode_band_32_1024 tbcode_band_16_128_four tbcode_band_16_256_two

# the pairs above with Z above 0, whose stores keep the sources that a running best
# can have, against the reference encoder with those cells marked
TBCODE_ZDROP_TESTS := $(foreach p,$(TBCODE_PES),$(foreach b,128 256,tbcode_zdrop_$(p)_$(b)))
$(foreach p,$(TBCODE_PES),$(foreach b,128 256, \
  $(call msw_test,tbcode_zdrop_$(p)_$(b),dv/tbcode/tbcode.f,tb_tbcode_$(p), \
    +query=1000 +flank=100 +width=$(b) +pairs=2 +zdrop=20 +name=tbcode_zdrop_$(p)_$(b),1)))
TBCODE_ZDROP_WIDE_TESTS := $(foreach p,$(TBCODE_PES),tbcode_zdrop_$(p)_1024 tbcode_zdrop_$(p)_1024_300)
$(foreach p,$(TBCODE_PES), \
  $(call msw_test,tbcode_zdrop_$(p)_1024,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
    +query=500 +flank=100 +width=1024 +pairs=2 +zdrop=20 +name=tbcode_zdrop_$(p)_1024,1) \
  $(call msw_test,tbcode_zdrop_$(p)_1024_300,dv/tbcode/tbcode.f,tb_tbcode_$(p), \
    +query=300 +flank=100 +width=1024 +pairs=2 +zdrop=20 +name=tbcode_zdrop_$(p)_1024_300,1))

# store bits against raw pointer bits, one line a case
.PHONY: tbcode
TBCODE_ALL := $(TBCODE_TESTS) $(TBCODE_SHORT_TESTS) $(TBCODE_GROUP_TESTS) $(TBCODE_BAND_TESTS) \
  $(TBCODE_SHIFT_TESTS) $(TBCODE_ZDROP_TESTS) $(TBCODE_ZDROP_WIDE_TESTS)
tbcode: $(foreach t,$(TBCODE_ALL),$(TEST_DIR)/$(t)/result)
	@for t in $(TBCODE_ALL); do \
	  grep -hE "^tbcode [a-z-]+ band" $(TEST_DIR)/$$t/sim.log || echo "$$t: no result"; done
	@for t in $(TBCODE_ALL); do \
	  grep -hE "^TEST " $(TEST_DIR)/$$t/sim.log || echo "TEST $$t FAIL no pass line"; done

$(call msw_test,tb_active,dv/tbcode/tb_active.f,tb_tb_active,+jobs=40,1)
$(call msw_test,tb_active_16,dv/tbcode/tb_active.f,tb_tb_active_16,+jobs=40 +name=tb_active_16,2)

# A 32 KiB store, whose word is narrower than a 64-PE raw record, checked for its contents only
# (+limit=0 leaves the compression to the cases above), the 16-PE one after a job aborted 700
# steps into its stream. With 64 PEs the store writes 128 bits a cycle, 2 bits a cell, so the
# first rows of these 300-base local and semi-global queries hold the lane array back.
$(call msw_test,tbcode_64_narrow,dv/tbcode/tbcode.f,tb_tbcode_64_narrow, \
  +query=300 +flank=100 +width=128 +pairs=1 +limit=0 +name=tbcode_64_narrow,4)
$(call msw_test,tbcode_16_narrow,dv/tbcode/tbcode.f,tb_tbcode_16_narrow, \
  +query=300 +flank=100 +width=256 +pairs=1 +limit=0 +abort_after=700 +name=tbcode_16_narrow,5)

# random geometries, groups of up to four cores included, with random pointer rows
$(foreach p,16 32 64, \
  $(call msw_test,tbcode_random_$(p),dv/tbcode/tbcode.f,tb_tbcode_$(p),+random=60 +name=tbcode_random_$(p),$(p)))

# random rows that outrun a 32 KiB store's word rate at 64 PEs, on jobs that mostly fit it
$(call msw_test,tbcode_64_behind,dv/tbcode/tbcode.f,tb_tbcode_64_narrow,+behind=24 +name=tbcode_64_behind,6)

# random geometries and rows through the two other builds with a record queue, the 64 KiB store
# of 64 PEs and the 32 KiB store of 32 PEs, whose words are a little short of a raw record
$(call msw_test,tbcode_random_64_store64,dv/tbcode/tbcode.f,tb_tbcode_64_store64, \
  +random=60 +name=tbcode_random_64_store64,7)
$(call msw_test,tbcode_random_32_narrow,dv/tbcode/tbcode.f,tb_tbcode_32_narrow, \
  +random=60 +name=tbcode_random_32_narrow,8)

# candidate codes over pointer matrices of simulated pairs, outside CI
TBCODE_CANDIDATE_DIR := $(BUILD_DIR)/tbcode_candidates
TBCODE_SHAPES := 1000_128 1000_256 1000_1024 500_1024 300_1024
TBCODE_DUMPS := $(foreach s,$(TBCODE_SHAPES),$(foreach m,0 1 2,$(TBCODE_CANDIDATE_DIR)/pointers_$(s)_$(m).txt))
tbcode_dump_word = $(word $(1),$(subst _, ,$(2)))

.PHONY: tbcode-candidates
tbcode-candidates: $(TBCODE_CANDIDATE_DIR)/tbcode_candidates $(TBCODE_DUMPS)
	@$(TBCODE_CANDIDATE_DIR)/tbcode_candidates $(TBCODE_CANDIDATE_DIR)

$(TBCODE_CANDIDATE_DIR)/tbcode_candidates: dv/tbcode/tbcode_candidates.cpp
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Wall -o $@ $<

$(TBCODE_CANDIDATE_DIR)/pointers_%.txt: dv/tbcode/tb_ptr_dump.sv dv/ref/msw_ref_pkg.sv
	@mkdir -p $(@D)
	@echo "pointers of $*"
	@$(call sim_cmd,dv/tbcode/ptr_dump.f,tb_ptr_dump,7,+query=$(call tbcode_dump_word,1,$*) \
	  +width=$(call tbcode_dump_word,2,$*) +mode=$(call tbcode_dump_word,3,$*) +pairs=2 +file=$@) \
	  > $(@D)/dump_$*.log 2>&1 || { tail -5 $(@D)/dump_$*.log; exit 1; }
