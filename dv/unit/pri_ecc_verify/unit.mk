# =============================================================================
# unit.mk : ECDSA_VERIFY program test on the point sequencer bench
# =============================================================================

VERIFY_DIR   := $(ROOT)/dv/unit/pri_ecc_verify
VERIFY_BUILD := $(BUILD)/pri_ecc_verify
VERIFY_SEED  ?= 17
VERIFY_LISTS := $(addprefix $(ROOT)/rtl/,pri_opmem.f pri_mont.f pri_malu.f pri_recode.f pri_ecc.f)
VERIFY_ECC   := $(ROOT)/dv/unit/pri_ecc
VERIFY_BENCH := $(VERIFY_ECC)/tb_ecc_table.sv $(VERIFY_ECC)/tb_ecc.sv

.PHONY: test-pri_ecc_verify test-pri_ecc_verify-long
UNIT_TESTS += test-pri_ecc_verify

$(VERIFY_BUILD)/verify.f: $(VERIFY_LISTS)
	mkdir -p $(VERIFY_BUILD)
	awk '!seen[$$0]++' $(VERIFY_LISTS) > $@

# The SystemVerilog bench and the C++ harness are the pri_ecc ones, driven
# by this test's own C++
$(VERIFY_BUILD)/obj/Vtb_ecc: $(VERIFY_BUILD)/verify.f $(wildcard $(ROOT)/rtl/*.sv) $(VERIFY_BENCH) \
	$(VERIFY_ECC)/tb_ecc_common.h $(VERIFY_DIR)/tb_ecc_verify.cpp
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 -Wno-fatal \
	  -f $(VERIFY_BUILD)/verify.f $(VERIFY_BENCH) $(VERIFY_DIR)/tb_ecc_verify.cpp \
	  --top-module tb_ecc -Mdir $(VERIFY_BUILD)/obj \
	  -CFLAGS -std=c++17 -CFLAGS -O2 -CFLAGS -Wno-deprecated-declarations \
	  -CFLAGS -I$(VERIFY_ECC) -LDFLAGS -lcrypto

test-pri_ecc_verify: $(VERIFY_BUILD)/obj/Vtb_ecc
	cd $(VERIFY_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(VERIFY_SEED) \
	  +seed=$(VERIFY_SEED)

# Every curve at every width, with more keys and the chosen scalars of P-521
test-pri_ecc_verify-long: $(VERIFY_BUILD)/obj/Vtb_ecc
	cd $(VERIFY_BUILD) && ./obj/Vtb_ecc +verilator+rand+reset+2 +verilator+seed+$(VERIFY_SEED) \
	  +seed=$(VERIFY_SEED) +long
