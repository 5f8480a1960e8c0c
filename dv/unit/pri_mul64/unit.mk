# =============================================================================
# unit.mk : pri_mul64 unit testbench
# =============================================================================

MUL64_BUILD := $(BUILD)/pri_mul64
MUL64_DIR   := $(ROOT)/dv/unit/pri_mul64
MUL64_TB    := $(MUL64_DIR)/tb_pri_mul64.cpp
MUL64_SEED  ?= 7
MUL64_COUNT ?= 200000

.PHONY: test-pri_mul64

$(MUL64_BUILD)/obj/Vpri_mul64: $(MUL64_TB) \
    $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_mul64.f)
	mkdir -p $(MUL64_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_mul64 -f rtl/pri_mul64.f --Mdir $(MUL64_BUILD)/obj \
	  -CFLAGS -std=c++17 $(MUL64_TB)

test-pri_mul64: $(MUL64_BUILD)/obj/Vpri_mul64
	cd $(MUL64_BUILD) && ./obj/Vpri_mul64 +verilator+rand+reset+2 \
	  +verilator+seed+$(MUL64_SEED) +seed=$(MUL64_SEED) +count=$(MUL64_COUNT)

UNIT_TESTS += test-pri_mul64
