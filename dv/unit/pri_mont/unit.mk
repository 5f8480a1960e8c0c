# =============================================================================
# unit.mk : pri_mont unit tests
# =============================================================================

MONT_DIR      := $(ROOT)/dv/unit/pri_mont
MONT_BUILD    := $(BUILD)/pri_mont
MONT_SEED     ?= 5
MONT_PRODUCTS ?= 2
MONT_RTL      := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_mont.f)
MONT_CFLAGS   := -CFLAGS -std=c++17 -CFLAGS -O1 -LDFLAGS -lcrypto

.PHONY: test-pri_mont test-pri_mont-sweep
UNIT_TESTS += test-pri_mont

$(MONT_BUILD)/full/Vtb_mont: $(MONT_RTL) $(ROOT)/rtl/pri_assert.svh $(MONT_DIR)/tb_mont.sv \
    $(MONT_DIR)/tb_mont.cpp
	mkdir -p $(MONT_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_mont.f dv/unit/pri_mont/tb_mont.sv $(MONT_DIR)/tb_mont.cpp \
	  --top-module tb_mont -Mdir $(MONT_BUILD)/full $(MONT_CFLAGS)

# Narrow digits: blocks of two at three digits, blocks of four at five
$(MONT_BUILD)/small2/Vtb_mont_small: $(MONT_RTL) $(MONT_DIR)/tb_mont_small.sv \
    $(MONT_DIR)/tb_mont_small.cpp
	mkdir -p $(MONT_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_mont.f dv/unit/pri_mont/tb_mont_small.sv $(MONT_DIR)/tb_mont_small.cpp \
	  --top-module tb_mont_small -GBlockDigits=2 -GLanes=4 -GMaxDigits=4 \
	  -Mdir $(MONT_BUILD)/small2 $(MONT_CFLAGS) -CFLAGS -DBLOCK_DIGITS=2 -CFLAGS -DMAX_DIGITS=4

$(MONT_BUILD)/small4/Vtb_mont_small: $(MONT_RTL) $(MONT_DIR)/tb_mont_small.sv \
    $(MONT_DIR)/tb_mont_small.cpp
	mkdir -p $(MONT_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_mont.f dv/unit/pri_mont/tb_mont_small.sv $(MONT_DIR)/tb_mont_small.cpp \
	  --top-module tb_mont_small -GBlockDigits=4 -GLanes=16 -GMaxDigits=8 \
	  -Mdir $(MONT_BUILD)/small4 $(MONT_CFLAGS) -CFLAGS -DBLOCK_DIGITS=4 -CFLAGS -DMAX_DIGITS=8

MONT_RUN := +verilator+rand+reset+2 +verilator+seed+$(MONT_SEED) +seed=$(MONT_SEED)

test-pri_mont: $(MONT_BUILD)/full/Vtb_mont $(MONT_BUILD)/small2/Vtb_mont_small \
    $(MONT_BUILD)/small4/Vtb_mont_small
	cd $(MONT_BUILD) && ./full/Vtb_mont $(MONT_RUN) +products=$(MONT_PRODUCTS)
	cd $(MONT_BUILD) && ./full/Vtb_mont $(MONT_RUN) +pri_mont_expect_fault
	cd $(MONT_BUILD) && ./small2/Vtb_mont_small $(MONT_RUN)
	cd $(MONT_BUILD) && ./small4/Vtb_mont_small $(MONT_RUN)

# Longer random sweep, not part of the default run
test-pri_mont-sweep: $(MONT_BUILD)/full/Vtb_mont
	cd $(MONT_BUILD) && ./full/Vtb_mont $(MONT_RUN) +products=16

# Deliberate test bugs, each planted in a copy under the build folder
.PHONY: test-pri_mont-mutants
test-pri_mont-mutants:
	python3 $(ROOT)/dv/unit/run_test_bugs.py --root $(ROOT) --unit pri_mont \
	  --table $(MONT_DIR)/mutants.tsv --build $(MONT_BUILD) --verilator $(VERILATOR) \
	  --vflags "$(VFLAGS_COMMON)"
