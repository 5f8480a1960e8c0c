# =============================================================================
# unit.mk : compute-cluster test of pri_mexp with its units
# =============================================================================

COMPUTE_DIR   := $(ROOT)/dv/unit/pri_compute
COMPUTE_BUILD := $(BUILD)/pri_compute
COMPUTE_SEED  ?= 11
COMPUTE_LISTS := $(addprefix $(ROOT)/rtl/,pri_opmem.f pri_mont.f pri_malu.f pri_recode.f pri_mexp.f)

.PHONY: test-pri_compute
UNIT_TESTS += test-pri_compute

# One file list from the units' lists, each file once
$(COMPUTE_BUILD)/compute.f: $(COMPUTE_LISTS)
	mkdir -p $(COMPUTE_BUILD)
	awk '!seen[$$0]++' $(COMPUTE_LISTS) > $@

$(COMPUTE_BUILD)/obj/Vtb_compute: $(COMPUTE_BUILD)/compute.f $(wildcard $(ROOT)/rtl/*.sv) \
	$(COMPUTE_DIR)/tb_compute.sv $(COMPUTE_DIR)/tb_compute.cpp $(COMPUTE_DIR)/tb_compute_svc.h
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 -Wno-fatal \
	  -f $(COMPUTE_BUILD)/compute.f rtl/pri_cmd_arb.sv dv/unit/pri_compute/tb_compute.sv \
	  $(COMPUTE_DIR)/tb_compute.cpp --top-module tb_compute -Mdir $(COMPUTE_BUILD)/obj \
	  -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -LDFLAGS -lcrypto

# RSA_PUB with full-length random exponents takes a third of the run's
# cycles, so CI leaves it to the long run, which runs every step
test-pri_compute: $(COMPUTE_BUILD)/obj/Vtb_compute
	cd $(COMPUTE_BUILD) && ./obj/Vtb_compute +verilator+rand+reset+2 \
	  +verilator+seed+$(COMPUTE_SEED) +skip=RSA_PUB_random

# RSA_CRT and DH at 2,048 bits, the full corner set at 1,024 and the
# inversion service on every curve modulus, outside CI. Each RSA_CRT job
# prints the cycles of its program stages.
.PHONY: test-pri_compute-long
test-pri_compute-long: $(COMPUTE_BUILD)/obj/Vtb_compute
	cd $(COMPUTE_BUILD) && ./obj/Vtb_compute +verilator+rand+reset+2 \
	  +verilator+seed+$(COMPUTE_SEED) +long +stages "+only=$(COMPUTE_ONLY)"
