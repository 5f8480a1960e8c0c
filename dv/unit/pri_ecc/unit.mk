# =============================================================================
# unit.mk : pri_ecc point sequencer test
# =============================================================================

ECC_DIR   := $(ROOT)/dv/unit/pri_ecc
ECC_BUILD := $(BUILD)/pri_ecc
ECC_SEED  ?= 13
ECC_LISTS := $(addprefix $(ROOT)/rtl/,pri_opmem.f pri_mont.f pri_malu.f pri_recode.f pri_ecc.f)
# Shared with the ECDSA_VERIFY test, whose model is the same
ECC_CFLAGS := -CFLAGS -std=c++17 -CFLAGS -Wno-deprecated-declarations -CFLAGS -I$(ECC_DIR) \
  -MAKEFLAGS OPT_FAST=-O2 -LDFLAGS -lcrypto

.PHONY: test-pri_ecc test-pri_ecc-halt test-pri_ecc-schedule test-pri_ecc-long \
  check-pri_ecc-curves
# The halt run shares the build, so the regression runs it inside test-pri_ecc
UNIT_TESTS += test-pri_ecc test-pri_ecc-schedule

# One file list from the units' lists, each file once
$(ECC_BUILD)/ecc.f: $(ECC_LISTS)
	mkdir -p $(ECC_BUILD)
	awk '!seen[$$0]++' $(ECC_LISTS) > $@

$(ECC_BUILD)/obj/Vtb_ecc: $(ECC_BUILD)/ecc.f $(wildcard $(ROOT)/rtl/*.sv) $(ECC_DIR)/tb_ecc.sv \
	$(ECC_DIR)/tb_ecc_table.sv $(ECC_DIR)/tb_ecc.cpp $(ECC_DIR)/tb_ecc_common.h
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 -Wno-fatal \
	  -f $(ECC_BUILD)/ecc.f dv/unit/pri_ecc/tb_ecc_table.sv dv/unit/pri_ecc/tb_ecc.sv \
	  $(ECC_DIR)/tb_ecc.cpp --top-module tb_ecc -Mdir $(ECC_BUILD)/obj $(ECC_CFLAGS)

test-pri_ecc: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +cases=$(ROOT)/dv/tests/cases
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +halt

# A doubling halted in flight, then a clean doubling
test-pri_ecc-halt: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +halt

# Every command of the middle co-Z bit of ECDSA_SIGN and ECDH on P-256 and of
# the middle X25519 step, compared with the cycle account of the interface
# specification
test-pri_ecc-schedule: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +schedule

# More random keys, every job case on every curve and the edge scalars on
# all three curves
test-pri_ecc-long: $(ECC_BUILD)/obj/Vtb_ecc
	cd $(ECC_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(ECC_SEED) \
	  +seed=$(ECC_SEED) +cases=$(ROOT)/dv/tests/cases +jobs +keys=8 +wide_keys=4 +edges

# The committed table must equal the generator's output
check-pri_ecc-curves:
	mkdir -p $(ECC_BUILD)
	python3 $(ECC_DIR)/gen_curves.py $(ECC_BUILD)/pri_ecc_curves.sv
	cmp $(ECC_BUILD)/pri_ecc_curves.sv $(ROOT)/rtl/pri_ecc_curves.sv
