# =============================================================================
# unit.mk : pri_mont_quotient unit testbench
# =============================================================================

QUOTIENT_BUILD := $(BUILD)/pri_mont_quotient
QUOTIENT_DIR   := $(ROOT)/dv/unit/pri_mont_quotient
QUOTIENT_TB    := $(QUOTIENT_DIR)/tb_pri_mont_quotient.cpp
QUOTIENT_FILES := rtl/pri_pkg.sv rtl/pri_mont_pkg.sv rtl/pri_mont_wide_add.sv \
                  rtl/pri_mont_quotient.sv
QUOTIENT_SEED  ?= 13

# Three parameter sets: the half's blocks of four digits with two late
# products, the blocks of two digits of the formal instance, whose first
# tree stage ends before its last level, and single digits (the digit-serial
# loop), whose tree has no level at all
QUOTIENT_CONFIGS := k4:4:8 k2:2:3 k1:1:1

.PHONY: test-pri_mont_quotient

define quotient_build
$(QUOTIENT_BUILD)/$(1)/Vpri_mont_quotient: $(QUOTIENT_TB) $(addprefix $(ROOT)/,$(QUOTIENT_FILES))
	mkdir -p $(QUOTIENT_BUILD)/$(1)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  --top-module pri_mont_quotient -GBlockDigits=$(2) -GFirstProducts=$(3) $(QUOTIENT_FILES) \
	  --Mdir $(QUOTIENT_BUILD)/$(1) -CFLAGS -std=c++17 \
	  -CFLAGS -DBLOCK_DIGITS=$(2) -CFLAGS -DFIRST_PRODUCTS=$(3) $(QUOTIENT_TB)
endef

$(foreach c,$(QUOTIENT_CONFIGS),$(eval $(call quotient_build,$(word 1,$(subst :, ,$(c))),$(word 2,$(subst :, ,$(c))),$(word 3,$(subst :, ,$(c))))))

test-pri_mont_quotient: $(foreach c,$(QUOTIENT_CONFIGS),$(QUOTIENT_BUILD)/$(word 1,$(subst :, ,$(c)))/Vpri_mont_quotient)
	status=0; \
	  for config in $(foreach c,$(QUOTIENT_CONFIGS),$(word 1,$(subst :, ,$(c)))); do \
	    $(QUOTIENT_BUILD)/$$config/Vpri_mont_quotient +verilator+rand+reset+2 \
	      +verilator+seed+$(QUOTIENT_SEED) +seed=$(QUOTIENT_SEED) || status=1; \
	  done; \
	  exit $$status

UNIT_TESTS += test-pri_mont_quotient
