# =============================================================================
# top.mk : top-level harness build and tests
# =============================================================================

TOP_DIR     := $(ROOT)/dv/top
TOP_BUILD   := $(BUILD)/top
TOP_OBJ     := $(TOP_BUILD)/obj
TOP_BIN     := $(TOP_OBJ)/Vprimrose_pka
TOP_SEED    ?= 1
TOP_SOURCES := $(sort $(wildcard $(TOP_DIR)/*.cpp))
TOP_HEADERS := $(sort $(wildcard $(TOP_DIR)/*.h))
TOP_MODEL   := $(ROOT)/dv/model/pri_model.cpp $(ROOT)/dv/model/corpus.cpp
TOP_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# Whole-design file list, or every RTL file while the list is missing
ifneq ($(wildcard $(ROOT)/rtl/primrose_pka.f),)
TOP_RTL_ARGS := -f $(ROOT)/rtl/primrose_pka.f
TOP_RTL_DEPS := $(ROOT)/rtl/primrose_pka.f \
  $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/rtl/primrose_pka.f))
else
TOP_RTL_PKGS := $(ROOT)/rtl/pri_pkg.sv $(filter-out %/pri_pkg.sv,$(wildcard $(ROOT)/rtl/*_pkg.sv))
TOP_RTL_DEPS := $(TOP_RTL_PKGS) $(filter-out $(TOP_RTL_PKGS),$(wildcard $(ROOT)/rtl/*.sv))
TOP_RTL_ARGS := +incdir+$(ROOT)/rtl $(TOP_RTL_DEPS)
endif

# Regression list, a few minutes in all
TOP_REGRESSION := \
  smoke registers rsa_pub rsa_pub_keys raw_ops corners validation input_checks \
  axi_errors record_error abort watchdog rings backpressure reset_traffic irq_race \
  key_port perf_rsa2048 corpus

# Longer sweeps, run on their own
TOP_EXTENDED := rsa_pub_sweep raw_sweep widths backpressure_long corpus_full

.PHONY: test-top test-top-extended top-build

UNIT_TESTS += test-top

top-build: $(TOP_BIN)

$(TOP_BIN): $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_MODEL) $(wildcard $(ROOT)/dv/model/*.h) $(TOP_RTL_DEPS)
	mkdir -p $(TOP_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS_COMMON) -Wno-fatal \
	  --top-module primrose_pka $(TOP_RTL_ARGS) -Mdir $(TOP_OBJ) \
	  -CFLAGS "-std=c++17 -O2 -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_SOURCES) $(TOP_MODEL) -o Vprimrose_pka

test-top: $(TOP_BIN)
	$(TOP_DIR)/run_top.sh $(TOP_BIN) $(TOP_BUILD) $(TOP_SEED) "$(TOP_RUNARGS)" $(TOP_REGRESSION)

test-top-extended: $(TOP_BIN)
	$(TOP_DIR)/run_top.sh $(TOP_BIN) $(TOP_BUILD) $(TOP_SEED) "$(TOP_RUNARGS)" $(TOP_EXTENDED)

test-top-%: $(TOP_BIN)
	cd $(TOP_BUILD) && $(TOP_BIN) +test=$* +seed=$(TOP_SEED) $(TOP_RUNARGS)
