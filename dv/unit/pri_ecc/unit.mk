# =============================================================================
# unit.mk : pri_ecc point sequencer test
# =============================================================================

ECC_DIR   := $(ROOT)/dv/unit/pri_ecc
ECC_BUILD := $(BUILD)/pri_ecc
ECC_SEED  ?= 13
ECC_LISTS := $(addprefix $(ROOT)/rtl/,pri_opmem.f pri_mont.f pri_malu.f pri_recode.f pri_ecc.f)

.PHONY: test-pri_ecc test-pri_ecc-halt test-pri_ecc-long check-pri_ecc-curves
# The halt run shares the build, so the regression runs it inside test-pri_ecc
UNIT_TESTS += test-pri_ecc

# One file list from the units' lists, each file once
$(ECC_BUILD)/ecc.f: $(ECC_LISTS)
	mkdir -p $(ECC_BUILD)
	awk '!seen[$$0]++' $(ECC_LISTS) > $@

$(ECC_BUILD)/obj/Vtb_ecc: $(ECC_BUILD)/ecc.f $(wildcard $(ROOT)/rtl/*.sv) $(ECC_DIR)/tb_ecc.sv \
	$(ECC_DIR)/tb_ecc_table.sv $(ECC_DIR)/tb_ecc.cpp $(ECC_DIR)/tb_ecc_common.h
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 -Wno-fatal \
	  -f $(ECC_BUILD)/ecc.f dv/unit/pri_ecc/tb_ecc_table.sv dv/unit/pri_ecc/tb_ecc.sv \
	  $(ECC_DIR)/tb_ecc.cpp --top-module tb_ecc -Mdir $(ECC_BUILD)/obj \
	  -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O2 -LDFLAGS -lcrypto

test-pri_ecc: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +cases=$(ROOT)/dv/tests/cases
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +halt

# A doubling halted in flight, then a clean doubling
test-pri_ecc-halt: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +halt

# More random keys and every job case on every curve
test-pri_ecc-long: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +cases=$(ROOT)/dv/tests/cases +jobs +keys=8 +wide_keys=4

# The committed table must equal the generator's output
check-pri_ecc-curves:
	mkdir -p $(ECC_BUILD)
	python3 $(ECC_DIR)/gen_curves.py $(ECC_BUILD)/pri_ecc_curves.sv
	cmp $(ECC_BUILD)/pri_ecc_curves.sv $(ROOT)/rtl/pri_ecc_curves.sv
