# =============================================================================
# unit.mk : pri_mont unit tests
# =============================================================================

MONT_DIR      := $(ROOT)/dv/unit/pri_mont
MONT_BUILD    := $(BUILD)/pri_mont
MONT_SEED     ?= 5
MONT_COMMANDS ?= 1000
MONT_RTL      := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_mont.f)
MONT_CFLAGS   := -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -LDFLAGS -lcrypto
MONT_BIN      := $(MONT_BUILD)/tb/Vtb_mont
MONT_ALU_BIN  := $(MONT_BUILD)/joined/Vtb_mont
MONT_ALU_RTL  := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_malu.f)

.PHONY: test-pri_mont test-pri_mont-sweep test-pri_mont-mutants
UNIT_TESTS += test-pri_mont

$(MONT_BIN): $(MONT_RTL) $(ROOT)/rtl/pri_assert.svh $(MONT_DIR)/tb_mont.sv $(MONT_DIR)/tb_mont.cpp
	mkdir -p $(MONT_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_mont.f dv/unit/pri_mont/tb_mont.sv $(MONT_DIR)/tb_mont.cpp \
	  --top-module tb_mont -Mdir $(MONT_BUILD)/tb $(MONT_CFLAGS)

# The same harness with the real pri_malu in place of its model of the ALU.
# The two file lists share the package and the RAM wrapper, so each file is
# read once. Warnings do not stop the build, as in pri_malu's own bench,
# because the simulator reports a split carry-save array of pri_malu as a
# combinational loop (UNOPTFLAT).
$(MONT_ALU_BIN): $(MONT_RTL) $(MONT_ALU_RTL) $(ROOT)/rtl/pri_assert.svh $(MONT_DIR)/tb_mont_alu.sv \
	$(MONT_DIR)/tb_mont.cpp
	mkdir -p $(MONT_BUILD)/joined
	cd $(ROOT) && awk '!seen[$$0]++' rtl/pri_mont.f rtl/pri_malu.f >$(MONT_BUILD)/joined/files.f && \
	  $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 -Wno-fatal \
	  -f $(MONT_BUILD)/joined/files.f dv/unit/pri_mont/tb_mont_alu.sv $(MONT_DIR)/tb_mont.cpp \
	  --top-module tb_mont_alu --prefix Vtb_mont -Mdir $(MONT_BUILD)/joined $(MONT_CFLAGS) -CFLAGS -DTB_MONT_ALU

# One seed, two runs at a time. Each run names its groups, and the runs that
# test faults alone turn off the MontSlotOwner assertion. A run listed in the
# known failures as test-pri_mont-NAME is reported and does not fail the
# target.
mont_runs = \
  'sizes:+groups=reference,sizes +products=$(3)' \
  'main:+groups=all-ones,forward,random,constant-time,measure +commands=$(2)' \
  'chain:+groups=chain-sizes,chain-cross,chain-beside +chains=$(3)' \
  'chain-ladder:+groups=chain-ladder,chain-measure' \
  'chain-random:+groups=chain-random +commands=$(2)' \
  'column-random:+groups=column-random +commands=$(2)' \
  'column-refused:+groups=column-refused +commands=$(2)' \
  'faults:+groups=faults,wipe +pri_mont_expect_fault' \
  'load-beside:+groups=load-beside +pri_mont_expect_fault' \
  'chain-faults:+groups=chain-fault,chain-wipe +pri_mont_expect_fault' \
  'chain-late:+groups=chain-late +pri_mont_expect_fault' \
  'chain-alu:+groups=chain-alu +pri_mont_expect_fault' \
  'chain-life:+groups=chain-lifetime +pri_mont_expect_fault'

mont_alu_runs = \
  'alu-chain:+groups=alu-sources,alu-interleave,alu-random,alu-measure +commands=600' \
  'alu-handoff:+groups=alu-handoff' \
  'alu-faults:+groups=alu-size,alu-clear +pri_mont_expect_fault +pri_malu_expect_fault'

define mont_seed
MONT_PARALLEL=2 $(MONT_DIR)/run_mont.sh $(MONT_BIN) $(1) $(call mont_runs,$(1),$(2),$(3)) || status=1;
MONT_PARALLEL=2 $(MONT_DIR)/run_mont.sh $(MONT_ALU_BIN) $(1) $(mont_alu_runs) || status=1;
endef

test-pri_mont: $(MONT_BIN) $(MONT_ALU_BIN)
	status=0; $(call mont_seed,$(MONT_SEED),$(MONT_COMMANDS),1) exit $$status

# Longer random runs on more seeds, outside the CI share
test-pri_mont-sweep: $(MONT_BIN) $(MONT_ALU_BIN)
	status=0; \
	  $(call mont_seed,11,4000,2) \
	  $(call mont_seed,12,4000,1) \
	  $(call mont_seed,13,4000,3) \
	  exit $$status

# Deliberate test bugs, each planted in a copy under the build folder
test-pri_mont-mutants:
	python3 $(ROOT)/dv/unit/run_test_bugs.py --root $(ROOT) --unit pri_mont \
	  --table $(MONT_DIR)/mutants.tsv --build $(MONT_BUILD) --verilator $(VERILATOR) \
	  --vflags "$(VFLAGS_COMMON)"
