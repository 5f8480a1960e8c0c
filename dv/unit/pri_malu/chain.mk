# =============================================================================
# chain.mk : pri_malu chain unit tests
# =============================================================================

MALU_CHAIN_BUILD    := $(BUILD)/pri_malu_chain
MALU_CHAIN_SEED     ?= 7
MALU_CHAIN_COMMANDS ?= 600
MALU_CHAIN_BIN      := $(MALU_CHAIN_BUILD)/obj/Vtb_malu_chain

.PHONY: test-pri_malu-chain test-pri_malu-chain-sweep
UNIT_TESTS += test-pri_malu-chain

$(MALU_CHAIN_BIN): $(ROOT)/rtl/pri_malu.f $(ROOT)/rtl/pri_pkg.sv $(wildcard $(ROOT)/rtl/pri_malu*.sv) \
	$(MALU_DIR)/tb_malu_chain.sv $(MALU_DIR)/tb_malu_chain.cpp
	mkdir -p $(MALU_CHAIN_BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 \
	  -f rtl/pri_malu.f dv/unit/pri_malu/tb_malu_chain.sv $(MALU_DIR)/tb_malu_chain.cpp \
	  --top-module tb_malu_chain -Mdir $(MALU_CHAIN_BUILD)/obj -CFLAGS -std=c++17 \
	  -MAKEFLAGS OPT_FAST=-O1 -LDFLAGS -lcrypto

# Each run names its groups. The fault run alone expects dropped commands.
malu_chain_runs = \
  'chain:+groups=reference,chain-sources,chain-entries,chain-random +commands=$(1)' \
  'timing:+groups=chain-issue,chain-latency' \
  'faults:+groups=chain-faults,chain-clear +pri_malu_expect_fault'

test-pri_malu-chain: $(MALU_CHAIN_BIN)
	$(MALU_DIR)/run_chain.sh $(MALU_CHAIN_BIN) $(MALU_CHAIN_SEED) $(call malu_chain_runs,$(MALU_CHAIN_COMMANDS))

# More seeds and commands, outside the CI share
test-pri_malu-chain-sweep: $(MALU_CHAIN_BIN)
	status=0; for seed in 21 22 23; do \
	  $(MALU_DIR)/run_chain.sh $(MALU_CHAIN_BIN) $$seed $(call malu_chain_runs,3000) || status=1; \
	done; exit $$status
