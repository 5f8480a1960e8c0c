# =============================================================================
# unit.mk : pri_ecc_curves unit testbench
# =============================================================================

CURVES_BUILD := $(BUILD)/pri_ecc_curves
CURVES_DIR   := $(ROOT)/dv/unit/pri_ecc_curves
CURVES_TB    := $(CURVES_DIR)/tb_pri_ecc_curves.cpp
CURVES_FILES := rtl/pri_pkg.sv rtl/pri_ecc_pkg.sv rtl/pri_ecc_curves.sv
CURVES_RTL   := $(addprefix $(ROOT)/,$(CURVES_FILES))

.PHONY: test-pri_ecc_curves

$(CURVES_BUILD)/obj/Vpri_ecc_curves: $(CURVES_TB) $(CURVES_RTL)
	mkdir -p $(CURVES_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_ecc_curves $(CURVES_FILES) --Mdir $(CURVES_BUILD)/obj \
	  -CFLAGS -std=c++17 -CFLAGS -Wno-deprecated-declarations -LDFLAGS -lcrypto $(CURVES_TB)

test-pri_ecc_curves: $(CURVES_BUILD)/obj/Vpri_ecc_curves
	cd $(CURVES_BUILD) && ./obj/Vpri_ecc_curves +verilator+rand+reset+2

UNIT_TESTS += test-pri_ecc_curves
