# =============================================================================
# gate.mk : poppy runs of the synthesized netlist
# =============================================================================

GATE_BUILD    := $(BUILD)/gate
GATE_NETLIST  := $(SYNTH_BUILD)/primrose_pka/primrose_pka.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MODELS   := $(ROOT)/dv/ram_models/fakeram7_256x34.sv
GATE_TEST     ?= gate_set
GATE_SEED     ?= 1

.PHONY: gate gate-reset-x gate-top gate-check-cells

gate-check-cells:
	@test $(words $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) -eq 5 \
	  || { echo "FAIL gate: ASAP7 RVT cell models not found in $(GATE_CELL_DIR)"; exit 1; }

# Reset from unknown state in four states, with the cells' timing off
gate-reset-x: $(SYNTH_BUILD)/primrose_pka/stamp | gate-check-cells
	mkdir -p $(GATE_BUILD)/reset_x
	cd $(GATE_BUILD)/reset_x && { $(POPPY) sim -nospecify --top reset_x_tb \
	    $(ROOT)/dv/gate/reset_x_tb.sv $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MODELS) > sim.log 2>&1; \
	  echo $$? > rc.txt; }
	@tail -n 3 $(GATE_BUILD)/reset_x/sim.log
	@test "$$(cat $(GATE_BUILD)/reset_x/rc.txt)" = 0 && grep -q '^PASS gate-reset-x' $(GATE_BUILD)/reset_x/sim.log \
	  || { echo "FAIL gate-reset-x"; exit 1; }

# The top-level harness built against the netlist. Every register starts at
# a random value and the test applies the reset.
$(GATE_BUILD)/top/Vprimrose_pka: $(SYNTH_BUILD)/primrose_pka/stamp $(TOP_SOURCES) $(TOP_HEADERS) \
    $(TOP_MODEL) $(wildcard $(ROOT)/dv/model/*.h) | gate-check-cells
	mkdir -p $(GATE_BUILD)/top
	cd $(ROOT) && $(POPPY) verilate --cc --exe --build -j $(JOBS) --x-assign unique --x-initial unique \
	  --timescale 1ps/1ps -Wno-fatal --top-module primrose_pka $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MODELS) \
	  -Mdir $(GATE_BUILD)/top -MAKEFLAGS OPT_FAST=-O1 \
	  -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_SOURCES) $(TOP_MODEL) -o Vprimrose_pka > $(GATE_BUILD)/top/build.log 2>&1

gate-top: $(GATE_BUILD)/top/Vprimrose_pka
	cd $(GATE_BUILD)/top && ./Vprimrose_pka +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) > run.log 2>&1; echo $$? > rc.txt
	@tail -n 4 $(GATE_BUILD)/top/run.log
	@test "$$(cat $(GATE_BUILD)/top/rc.txt)" = 0 && grep -q '^PASS top-$(GATE_TEST)' $(GATE_BUILD)/top/run.log \
	  || { echo "FAIL gate-top"; exit 1; }

gate: gate-reset-x gate-top
