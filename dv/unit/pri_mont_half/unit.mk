# =============================================================================
# unit.mk : pri_mont_half unit tests
# =============================================================================

HALF_DIR    := $(ROOT)/dv/unit/pri_mont_half
HALF_BUILD  := $(BUILD)/pri_mont_half
HALF_SEED   ?= 3
HALF_ROUNDS ?= 1
HALF_FILES  := rtl/pri_pkg.sv rtl/pri_mont_pkg.sv rtl/pri_mul_tile.sv rtl/pri_mul64.sv \
               rtl/pri_mont_lane.sv rtl/pri_mont_column.sv rtl/pri_mont_wide_add.sv \
               rtl/pri_mont_quotient.sv rtl/pri_mont_half_file.sv rtl/pri_mont_half_operands.sv \
               rtl/pri_mont_half_sums.sv rtl/pri_mont_half_retire.sv rtl/pri_mont_half_arrive.sv \
               rtl/pri_mont_half_written.sv rtl/pri_mont_half_seq.sv rtl/pri_mont_half_issue.sv \
               rtl/pri_mont_half_accum.sv rtl/pri_mont_half_final.sv rtl/pri_mont_half.sv
HALF_DEPS   := $(addprefix $(ROOT)/,$(HALF_FILES)) $(ROOT)/rtl/pri_assert.svh \
               $(HALF_DIR)/tb_mont_half.sv $(HALF_DIR)/tb_mont_half.cpp
HALF_CFLAGS := -CFLAGS -std=c++17 -LDFLAGS -lcrypto -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

.PHONY: test-pri_mont_half test-pri_mont_half-sweep
UNIT_TESTS += test-pri_mont_half

# Configuration name, digit width, block digits, lanes, most digits
define HALF_CONFIG
$(HALF_BUILD)/$(1)/Vtb_mont_half: $(HALF_DEPS)
	mkdir -p $(HALF_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 +incdir+rtl \
	  $(HALF_FILES) dv/unit/pri_mont_half/tb_mont_half.sv $(HALF_DIR)/tb_mont_half.cpp \
	  --top-module tb_mont_half -GDigitW=$(2) -GBlockDigits=$(3) -GLanes=$(4) -GMaxDigits=$(5) \
	  -Mdir $(HALF_BUILD)/$(1) $(HALF_CFLAGS) -CFLAGS -DDIGIT_W=$(2) \
	  -CFLAGS -DBLOCK_DIGITS=$(3) -CFLAGS -DMAX_DIGITS=$(5)
endef

$(eval $(call HALF_CONFIG,wide,64,4,8,64))
$(eval $(call HALF_CONFIG,narrow2,4,2,4,16))
$(eval $(call HALF_CONFIG,narrow4,4,4,8,32))

HALF_RUN := +verilator+rand+reset+2 +verilator+seed+$(HALF_SEED) +seed=$(HALF_SEED)

test-pri_mont_half: $(HALF_BUILD)/wide/Vtb_mont_half $(HALF_BUILD)/narrow2/Vtb_mont_half \
    $(HALF_BUILD)/narrow4/Vtb_mont_half
	cd $(HALF_BUILD) && ./narrow2/Vtb_mont_half $(HALF_RUN)
	cd $(HALF_BUILD) && ./narrow4/Vtb_mont_half $(HALF_RUN)
	cd $(HALF_BUILD) && ./wide/Vtb_mont_half $(HALF_RUN) +rounds=$(HALF_ROUNDS)

# Longer random run of the wide configuration, not part of the default run
test-pri_mont_half-sweep: $(HALF_BUILD)/wide/Vtb_mont_half
	cd $(HALF_BUILD) && ./wide/Vtb_mont_half $(HALF_RUN) +rounds=8
