# =============================================================================
# tools.mk : commands of the synthesis, simulator and layout tools
# =============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy

# Elaboration check: chip rules refuse undriven and multiply driven nets and
# loops, and --no-latches refuses latches. The macro models are trusted text.
ELAB_MODELS := $(wildcard $(ROOT)/dv/ram_models/*.sv)

.PHONY: elab

elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(foreach model,$(ELAB_MODELS),--ours $(model)) \
	  --lists $(BUILD)/elab/$(TOP)_ \
	  $(shell sed -e 's|^+incdir+|-I $(ROOT)/|' -e '/^-I/!s|^rtl/|$(ROOT)/rtl/|' $(TOP_LIST))
	@echo "PASS elab"

# Synthesis and its summary
include $(ROOT)/tools/synth.mk

# Layout, equivalence and gate-level runs
include $(ROOT)/tools/pnr.mk
include $(ROOT)/tools/gate.mk
