# =============================================================================
# gate.mk : poppy runs of the synthesized and routed netlists
# =============================================================================

GATE_BUILD    := $(BUILD)/gate
GATE_NETLIST  := $(SYNTH_BUILD)/primrose_pka/primrose_pka.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MODELS   := $(ROOT)/dv/ram_models/fakeram7_256x34.sv
GATE_TEST     ?= gate_set
GATE_SEED     ?= 1

.PHONY: gate gate-reset-x gate-reset-x-routed gate-top gate-top-routed gate-check-cells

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

# =============================================================================
# Routed units joined by the routed glue
# =============================================================================

# The top is the one that the glue's cut writes (joined.v), holding the
# routed glue and the unit instances, so the joined netlist is made only of
# layouts. The array enters as its front end's layout with the half engine's
# layout under it. The multiplier's own layout is not part of the design.
GATE_ROUTED_UNITS  := csr dma ecc glue guard key malu mexp mont_front mont_half opmem recode ring
GATE_ROUTED_STAMPS := $(foreach unit,$(GATE_ROUTED_UNITS),$(PNR_BUILD)/$(unit)/stamp)
GATE_ROUTED_NETS   := $(foreach unit,$(GATE_ROUTED_UNITS),$(call pnr_block_dir,$(unit))/6_final.v)
GATE_ROUTED_TOP    := $(PNR_GLUE_CUT)/joined.v
GATE_JOIN_CHECK    := $(ROOT)/pnr/join_check.py

$(GATE_BUILD)/top_routed/join.txt: $(GATE_ROUTED_STAMPS) $(GATE_JOIN_CHECK)
	mkdir -p $(GATE_BUILD)/top_routed
	md5sum $(GATE_ROUTED_TOP) $(GATE_ROUTED_NETS) > $(GATE_BUILD)/top_routed/netlists.txt
	$(GATE_JOIN_CHECK) --glue $(GATE_ROUTED_TOP) $(GATE_ROUTED_NETS) > $@.part
	mv $@.part $@

$(GATE_BUILD)/top_routed/Vprimrose_pka: $(GATE_BUILD)/top_routed/join.txt $(TOP_SOURCES) $(TOP_HEADERS) \
    $(TOP_MODEL) $(wildcard $(ROOT)/dv/model/*.h) | gate-check-cells
	cd $(ROOT) && $(POPPY) verilate --cc --exe --build -j $(JOBS) --x-assign unique --x-initial unique \
	  --timescale 1ps/1ps -Wno-fatal --top-module primrose_pka $(GATE_ROUTED_TOP) $(GATE_ROUTED_NETS) \
	  $(GATE_CELLS) $(GATE_MODELS) \
	  -Mdir $(GATE_BUILD)/top_routed -MAKEFLAGS OPT_FAST=-O1 \
	  -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_SOURCES) $(TOP_MODEL) -o Vprimrose_pka > $(GATE_BUILD)/top_routed/build.log 2>&1

# Reset from unknown state in four states, as gate-reset-x
gate-reset-x-routed: $(GATE_BUILD)/top_routed/join.txt | gate-check-cells
	mkdir -p $(GATE_BUILD)/reset_x_routed
	cd $(GATE_BUILD)/reset_x_routed && { $(POPPY) sim -nospecify --top reset_x_tb \
	    $(ROOT)/dv/gate/reset_x_tb.sv $(GATE_ROUTED_TOP) $(GATE_ROUTED_NETS) $(GATE_CELLS) $(GATE_MODELS) \
	    > sim.log 2>&1; echo $$? > rc.txt; }
	@tail -n 3 $(GATE_BUILD)/reset_x_routed/sim.log
	@test "$$(cat $(GATE_BUILD)/reset_x_routed/rc.txt)" = 0 && grep -q '^PASS gate-reset-x' $(GATE_BUILD)/reset_x_routed/sim.log \
	  || { echo "FAIL gate-reset-x-routed"; exit 1; }

gate-top-routed: $(GATE_BUILD)/top_routed/Vprimrose_pka
	cd $(GATE_BUILD)/top_routed && ./Vprimrose_pka +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) > run.log 2>&1; echo $$? > rc.txt
	@tail -n 4 $(GATE_BUILD)/top_routed/run.log
	@test "$$(cat $(GATE_BUILD)/top_routed/rc.txt)" = 0 && grep -q '^PASS top-$(GATE_TEST)' $(GATE_BUILD)/top_routed/run.log \
	  || { echo "FAIL gate-top-routed"; exit 1; }

gate: gate-reset-x gate-top
