# =============================================================================
# unit.mk : pri_dma unit testbench
# =============================================================================

PRI_DMA_DIR     := $(ROOT)/dv/unit/pri_dma
PRI_DMA_BUILD   := $(BUILD)/pri_dma
PRI_DMA_SEEDS   ?= 1 2 3
PRI_DMA_RTL     := $(addprefix $(ROOT)/,$(filter rtl/%,$(shell cat $(ROOT)/rtl/pri_dma.f)))
PRI_DMA_TB      := $(PRI_DMA_DIR)/pri_dma_tb.sv $(PRI_DMA_DIR)/tb_pri_dma.cpp
PRI_DMA_CFLAGS  := -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -LDFLAGS -lcrypto
PRI_DMA_VFLAGS  := --cc --exe --build -j 2 --top-module pri_dma_tb -o Vpri_dma_tb \
                   -f rtl/pri_dma.f dv/unit/pri_dma/pri_dma_tb.sv dv/unit/pri_dma/tb_pri_dma.cpp

# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

$(PRI_DMA_BUILD)/sim/Vpri_dma_tb: $(PRI_DMA_RTL) $(ROOT)/rtl/pri_dma.f $(PRI_DMA_TB)
	mkdir -p $(PRI_DMA_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) $(PRI_DMA_VFLAGS) $(PRI_DMA_CFLAGS) \
	    -Mdir $(PRI_DMA_BUILD)/sim

.PHONY: test-pri_dma
test-pri_dma: $(PRI_DMA_BUILD)/sim/Vpri_dma_tb
	cd $(PRI_DMA_BUILD) && for seed in $(PRI_DMA_SEEDS); do \
	    ./sim/Vpri_dma_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	        || exit 1; \
	done

UNIT_TESTS += test-pri_dma
