# =============================================================================
# unit.mk : pri_opmem unit test
# =============================================================================

OPMEM_DIR   := $(ROOT)/dv/unit/pri_opmem
OPMEM_BUILD := $(BUILD)/pri_opmem
OPMEM_SEED  ?= 11

OPMEM_SOURCES := $(ROOT)/rtl/pri_pkg.sv $(ROOT)/rtl/pri_ram_1p.sv $(ROOT)/rtl/pri_opmem_bank.sv \
  $(ROOT)/rtl/pri_opmem.sv $(ROOT)/dv/ram_models/fakeram7_256x34.sv $(OPMEM_DIR)/tb_pri_opmem.sv

.PHONY: test-pri_opmem
UNIT_TESTS += test-pri_opmem

# The test runs on the macro models, the arrays that synthesis places
$(OPMEM_BUILD)/obj/Vtb_pri_opmem: $(OPMEM_SOURCES) $(ROOT)/rtl/pri_opmem.f \
  $(ROOT)/dv/ram_models/ram_models.f
	mkdir -p $(OPMEM_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  +define+PRI_USE_MACROS -f rtl/pri_opmem.f -f dv/ram_models/ram_models.f \
	  dv/unit/pri_opmem/tb_pri_opmem.sv --top-module tb_pri_opmem \
	  -Mdir $(OPMEM_BUILD)/obj -MAKEFLAGS OPT_FAST=-O0

test-pri_opmem: $(OPMEM_BUILD)/obj/Vtb_pri_opmem
	cd $(OPMEM_BUILD) && ./obj/Vtb_pri_opmem +verilator+rand+reset+2 \
	  +verilator+seed+$(OPMEM_SEED) +seed=$(OPMEM_SEED)
