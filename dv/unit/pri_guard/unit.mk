# =============================================================================
# unit.mk : pri_guard unit testbench
# =============================================================================

GUARD_BUILD := $(BUILD)/pri_guard
GUARD_DIR   := $(ROOT)/dv/unit/pri_guard
GUARD_TB    := $(GUARD_DIR)/tb_pri_guard.cpp
GUARD_SEED  ?= 5

.PHONY: test-pri_guard mutants-pri_guard

$(GUARD_BUILD)/obj/Vpri_guard: $(GUARD_TB) \
    $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_guard.f)
	mkdir -p $(GUARD_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_guard -f rtl/pri_guard.f --Mdir $(GUARD_BUILD)/obj \
	  -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O0 $(GUARD_TB)

test-pri_guard: $(GUARD_BUILD)/obj/Vpri_guard
	cd $(GUARD_BUILD) && ./obj/Vpri_guard +verilator+rand+reset+2 \
	  +verilator+seed+$(GUARD_SEED) +seed=$(GUARD_SEED)

# Deliberate test bugs, each planted in a copy under the build folder. The
# runner is shared by the unit testbenches.
mutants-pri_guard:
	python3 $(ROOT)/dv/unit/run_test_bugs.py --root $(ROOT) --unit pri_guard \
	  --table $(GUARD_DIR)/mutants.tsv --build $(GUARD_BUILD) --verilator $(VERILATOR) \
	  --vflags "$(VFLAGS_COMMON)"

UNIT_TESTS += test-pri_guard
