# =============================================================================
# unit.mk : pri_guard unit testbench
# =============================================================================

GUARD_BUILD := $(BUILD)/pri_guard
GUARD_DIR   := $(ROOT)/dv/unit/pri_guard
GUARD_TB    := $(GUARD_DIR)/tb_pri_guard.cpp
GUARD_SEED  ?= 5
# Halt copies as at the top level
GUARD_HALTS := 8

.PHONY: test-pri_guard mutants-pri_guard

$(GUARD_BUILD)/obj/Vpri_guard: $(GUARD_TB) $(GUARD_DIR)/tb_pri_guard.vlt \
    $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_guard.f)
	mkdir -p $(GUARD_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_guard -GNumHalt=$(GUARD_HALTS) $(GUARD_DIR)/tb_pri_guard.vlt \
	  -f rtl/pri_guard.f --Mdir $(GUARD_BUILD)/obj \
	  -CFLAGS -std=c++17 -CFLAGS -DGUARD_HALTS=$(GUARD_HALTS) -MAKEFLAGS OPT_FAST=-O0 $(GUARD_TB)

# The folded state copy of the point sequencer, whose pairs reach the guard
$(GUARD_BUILD)/copy/Vtb_copy: $(GUARD_DIR)/tb_copy.sv $(GUARD_DIR)/tb_copy.cpp \
    $(ROOT)/rtl/pri_pkg.sv $(ROOT)/rtl/pri_ecc_copy.sv
	mkdir -p $(GUARD_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) -DPRI_NO_ASSERT \
	  --top-module tb_copy +incdir+rtl rtl/pri_pkg.sv rtl/pri_ecc_copy.sv $(GUARD_DIR)/tb_copy.sv \
	  --Mdir $(GUARD_BUILD)/copy -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O2 $(GUARD_DIR)/tb_copy.cpp

test-pri_guard: $(GUARD_BUILD)/obj/Vpri_guard $(GUARD_BUILD)/copy/Vtb_copy
	cd $(GUARD_BUILD) && ./copy/Vtb_copy +verilator+rand+reset+2 \
	  +verilator+seed+$(GUARD_SEED) +seed=$(GUARD_SEED)
	cd $(GUARD_BUILD) && ./obj/Vpri_guard +verilator+rand+reset+2 \
	  +verilator+seed+$(GUARD_SEED) +seed=$(GUARD_SEED)

# Deliberate test bugs, each planted in a copy under the build folder. The
# runner is shared by the unit testbenches.
mutants-pri_guard:
	python3 $(ROOT)/dv/unit/run_test_bugs.py --root $(ROOT) --unit pri_guard \
	  --table $(GUARD_DIR)/mutants.tsv --build $(GUARD_BUILD) --verilator $(VERILATOR) \
	  --vflags "$(VFLAGS_COMMON)"

UNIT_TESTS += test-pri_guard
