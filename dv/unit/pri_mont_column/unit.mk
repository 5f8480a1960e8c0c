# =============================================================================
# unit.mk : pri_mont_column unit testbench
# =============================================================================

COLUMN_BUILD := $(BUILD)/pri_mont_column
COLUMN_DIR   := $(ROOT)/dv/unit/pri_mont_column
COLUMN_TB    := $(COLUMN_DIR)/tb_pri_mont_column.cpp
COLUMN_FILES := rtl/pri_pkg.sv rtl/pri_mont_pkg.sv rtl/pri_mont_column.sv
COLUMN_SEED  ?= 11
COLUMN_TERMS ?= 10

.PHONY: test-pri_mont_column

$(COLUMN_BUILD)/obj/Vpri_mont_column: $(COLUMN_TB) $(addprefix $(ROOT)/,$(COLUMN_FILES))
	mkdir -p $(COLUMN_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_mont_column -GTerms=$(COLUMN_TERMS) $(COLUMN_FILES) \
	  --Mdir $(COLUMN_BUILD)/obj -CFLAGS -std=c++17 -CFLAGS -DTERMS=$(COLUMN_TERMS) $(COLUMN_TB)

test-pri_mont_column: $(COLUMN_BUILD)/obj/Vpri_mont_column
	cd $(COLUMN_BUILD) && ./obj/Vpri_mont_column +verilator+rand+reset+2 \
	  +verilator+seed+$(COLUMN_SEED) +seed=$(COLUMN_SEED)

UNIT_TESTS += test-pri_mont_column
