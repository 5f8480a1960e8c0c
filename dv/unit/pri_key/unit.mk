# =============================================================================
# unit.mk : pri_key unit test
# =============================================================================

KEY_DIR   := $(ROOT)/dv/unit/pri_key
KEY_BUILD := $(BUILD)/pri_key
KEY_SEED  ?= 5

KEY_SOURCES := $(ROOT)/rtl/pri_pkg.sv $(ROOT)/rtl/pri_ram_1p.sv $(ROOT)/rtl/pri_key_slot.sv \
  $(ROOT)/rtl/pri_key_xfer.sv $(ROOT)/rtl/pri_key.sv $(ROOT)/dv/ram_models/fakeram7_256x34.sv $(KEY_DIR)/tb_pri_key.sv \
  $(KEY_DIR)/tb_pri_key_wipe.sv

.PHONY: test-pri_key
UNIT_TESTS += test-pri_key

# The test runs on the macro models, the arrays that synthesis places
$(KEY_BUILD)/obj/Vtb_pri_key: $(KEY_SOURCES) $(ROOT)/rtl/pri_key.f \
  $(ROOT)/dv/ram_models/ram_models.f
	mkdir -p $(KEY_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --binary --timing -j 2 -Wno-fatal \
	  +define+PRI_USE_MACROS -f rtl/pri_key.f -f dv/ram_models/ram_models.f \
	  dv/unit/pri_key/tb_pri_key.sv dv/unit/pri_key/tb_pri_key_wipe.sv --top-module tb_pri_key \
	  -Mdir $(KEY_BUILD)/obj -MAKEFLAGS OPT_FAST=-O0

test-pri_key: $(KEY_BUILD)/obj/Vtb_pri_key
	cd $(KEY_BUILD) && ./obj/Vtb_pri_key +verilator+rand+reset+2 \
	  +verilator+seed+$(KEY_SEED) +seed=$(KEY_SEED)
