# =============================================================================
# unit.mk : pri_malu unit test
# =============================================================================

MALU_DIR   := $(ROOT)/dv/unit/pri_malu
MALU_BUILD := $(BUILD)/pri_malu
MALU_SEED  ?= 7

.PHONY: test-pri_malu
UNIT_TESTS += test-pri_malu

$(MALU_BUILD)/obj/Vtb_malu: $(ROOT)/rtl/pri_malu.f $(ROOT)/rtl/pri_pkg.sv $(wildcard $(ROOT)/rtl/pri_malu*.sv) \
	$(MALU_DIR)/tb_malu.sv $(MALU_DIR)/tb_malu.cpp
	mkdir -p $(MALU_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_malu.f dv/unit/pri_malu/tb_malu.sv $(MALU_DIR)/tb_malu.cpp \
	  --top-module tb_malu -Mdir $(MALU_BUILD)/obj -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 \
	  -LDFLAGS -lcrypto

test-pri_malu: $(MALU_BUILD)/obj/Vtb_malu
	cd $(MALU_BUILD) && ./obj/Vtb_malu +verilator+rand+reset+2 +verilator+seed+$(MALU_SEED)
-include $(MALU_DIR)/chain.mk
