# =============================================================================
# unit.mk : pri_ring and pri_csr unit tests
# =============================================================================

RING_DIR   := $(ROOT)/dv/unit/pri_ring
RING_BUILD := $(BUILD)/pri_ring
RING_SEED  ?= 5
RING_TESTS := weights prefetch doorbell validate abort watchdog watchdog_store wait_long no_stall \
  order random curve pool pool_passed pool_rotation pool_rotation_255

# The pool test runs curve signing jobs in the product build and the larger
# random-word needs of the full build's RSA_CRT and DH
RING_FULL_TESTS := $(RING_TESTS)

RING_RTL := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_ring.f)
CSR_RTL  := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_csr.f)

.PHONY: test-pri_ring test-pri_ring_sched test-pri_csr
UNIT_TESTS += test-pri_ring test-pri_ring_sched test-pri_csr

$(RING_BUILD)/ring/Vtb_pri_ring: $(RING_RTL) $(ROOT)/rtl/pri_ring.f $(ROOT)/rtl/pri_assert.svh \
  $(RING_DIR)/tb_pri_ring.sv
	mkdir -p $(RING_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  -f rtl/pri_ring.f dv/unit/pri_ring/tb_pri_ring.sv --top-module tb_pri_ring \
	  -Mdir $(RING_BUILD)/ring -MAKEFLAGS OPT_FAST=-O0

# The same ring built with a package in which RSA_CRT and DH are built. The
# edit must add two lines and change two, or the build stops.
$(RING_BUILD)/full/pri_pkg.sv: $(ROOT)/rtl/pri_pkg.sv $(RING_DIR)/full_config.sed
	mkdir -p $(@D)
	sed -f $(RING_DIR)/full_config.sed $< > $@
	test "$$(diff $< $@ | grep -c '^>')" -eq 4
	sed 's|^rtl/pri_pkg.sv|$@|' $(ROOT)/rtl/pri_ring.f > $(@D)/pri_ring.f

$(RING_BUILD)/full/Vtb_pri_ring: $(RING_BUILD)/full/pri_pkg.sv $(RING_RTL) \
  $(ROOT)/rtl/pri_assert.svh $(RING_DIR)/tb_pri_ring.sv
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  -f $(RING_BUILD)/full/pri_ring.f dv/unit/pri_ring/tb_pri_ring.sv --top-module tb_pri_ring \
	  -Mdir $(RING_BUILD)/full -MAKEFLAGS OPT_FAST=-O0

# Every test runs on both builds, and the target fails if any of them does
test-pri_ring: $(RING_BUILD)/ring/Vtb_pri_ring $(RING_BUILD)/full/Vtb_pri_ring
	cd $(RING_BUILD) && status=0; \
	for test in $(RING_TESTS); do \
	  ./ring/Vtb_pri_ring +verilator+rand+reset+2 +verilator+seed+$(RING_SEED) \
	    +seed=$(RING_SEED) +test=$$test +config=product || status=1; \
	done; \
	for test in $(RING_FULL_TESTS); do \
	  ./full/Vtb_pri_ring +verilator+rand+reset+2 +verilator+seed+$(RING_SEED) \
	    +seed=$(RING_SEED) +test=$$test +config=full || status=1; \
	done; exit $$status

# The scheduler alone, with its inputs set cycle by cycle
$(RING_BUILD)/sched/Vtb_pri_ring_sched: $(RING_RTL) $(ROOT)/rtl/pri_ring.f $(ROOT)/rtl/pri_assert.svh \
  $(RING_DIR)/tb_pri_ring_sched.sv
	mkdir -p $(RING_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  -f rtl/pri_ring.f dv/unit/pri_ring/tb_pri_ring_sched.sv --top-module tb_pri_ring_sched \
	  -Mdir $(RING_BUILD)/sched -MAKEFLAGS OPT_FAST=-O0

test-pri_ring_sched: $(RING_BUILD)/sched/Vtb_pri_ring_sched
	cd $(RING_BUILD) && ./sched/Vtb_pri_ring_sched +verilator+rand+reset+2 \
	  +verilator+seed+$(RING_SEED)

$(RING_BUILD)/csr/Vtb_pri_csr: $(CSR_RTL) $(ROOT)/rtl/pri_csr.f $(ROOT)/rtl/pri_assert.svh \
  $(RING_DIR)/tb_pri_csr.sv
	mkdir -p $(RING_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  -f rtl/pri_csr.f dv/unit/pri_ring/tb_pri_csr.sv --top-module tb_pri_csr \
	  -Mdir $(RING_BUILD)/csr -MAKEFLAGS OPT_FAST=-O0

# The register header's layouts are checked at compile time
test-pri_csr: $(RING_BUILD)/csr/Vtb_pri_csr
	cd $(RING_BUILD) && ./csr/Vtb_pri_csr +verilator+rand+reset+2 \
	  +verilator+seed+$(RING_SEED) +seed=$(RING_SEED)
	$(CC) -std=c11 -Wall -Wextra -Werror -I$(ROOT)/sw -fsyntax-only $(RING_DIR)/regs_layout.c
	@echo "PASS regs_layout"
