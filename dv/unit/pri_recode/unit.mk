# =============================================================================
# unit.mk : pri_recode unit testbench
# =============================================================================

RECODE_BUILD := $(BUILD)/pri_recode
RECODE_DIR   := $(ROOT)/dv/unit/pri_recode
RECODE_TB    := $(RECODE_DIR)/tb_pri_recode.cpp $(RECODE_DIR)/recode_ref.cpp
RECODE_SEED  ?= 11
RECODE_ARGS  ?=

.PHONY: test-pri_recode mutants-pri_recode

$(RECODE_BUILD)/obj/Vpri_recode: $(RECODE_TB) $(RECODE_DIR)/recode_ref.h \
    $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_recode.f)
	mkdir -p $(RECODE_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_recode -f rtl/pri_recode.f --Mdir $(RECODE_BUILD)/obj \
	  -CFLAGS "-std=c++17 -I$(RECODE_DIR)" -MAKEFLAGS OPT_FAST=-O2 -LDFLAGS -lcrypto $(RECODE_TB)

test-pri_recode: $(RECODE_BUILD)/obj/Vpri_recode
	cd $(RECODE_BUILD) && ./obj/Vpri_recode +verilator+rand+reset+2 \
	  +verilator+seed+$(RECODE_SEED) +seed=$(RECODE_SEED) $(RECODE_ARGS)

# Deliberate test bugs, each planted in a copy under the build folder
mutants-pri_recode:
	python3 $(ROOT)/dv/unit/run_test_bugs.py --root $(ROOT) --unit pri_recode \
	  --table $(RECODE_DIR)/mutants.tsv --build $(RECODE_BUILD) --verilator $(VERILATOR) \
	  --vflags "$(VFLAGS_COMMON)" --make-args "RECODE_ARGS=+random=6"

UNIT_TESTS += test-pri_recode
