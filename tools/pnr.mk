# =============================================================================
# pnr.mk : laypnr layout of each unit under the stock flow
# =============================================================================

LAYPNR      ?= $(shell command -v laypnr)
PNR_BUILD   := $(BUILD)/pnr
PNR_CONFIG  := $(ROOT)/pnr/config.mk
PNR_CORES   ?= 2
PNR_TIMEOUT ?= 5400
PNR_WIRING  := $(ROOT)/tools/wiring_check.tcl
PNR_SETTINGS := $(PNR_CONFIG) $(SYNTH_SDC) $(ROOT)/pnr/time_reset.tcl \
                $(ROOT)/pnr/figures.tcl $(ROOT)/pnr/cts_hold.tcl $(ROOT)/pnr/front_macros.tcl \
                $(ROOT)/pnr/front_pins.tcl \
                $(PNR_WIRING)
PNR_REPORT  := $(ROOT)/pnr/pnr_report.py

# Every unit with a file list is laid out from its own synthesized netlist,
# but the array (mont), which is too large for the flow whole. Its half
# engine (mont_half) is laid out first, and its front end (mont_front) then
# places two copies of the half's abstract. The top's glue is laid out from
# its netlist of synth-glue with the units cut out and their pins made ports
# of the glue (pnr/glue_ports.py).
PNR_BLOCKS := mont_half
PNR_GLUE   := glue
PNR_ALL    := $(filter-out mont,$(SYNTH_UNITS)) $(SYNTH_PARTS) $(PNR_GLUE)
PNR_UNITS  ?= $(PNR_ALL)
PNR_GLUE_CUT := $(PNR_BUILD)/$(PNR_GLUE)/cut
pnr_block_dir = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_top       = $(if $(filter $(PNR_GLUE),$(1)),pri_glue,$(call synth_top,$(1)))
pnr_netlist   = $(if $(filter $(PNR_GLUE),$(1)),$(PNR_GLUE_CUT)/pri_glue.v,$(SYNTH_BUILD)/$(1)/$(call synth_top,$(1)).v)
pnr_needs     = $(if $(filter mont_front,$(1)),$(PNR_BUILD)/mont_half/stamp) \
                $(if $(filter $(PNR_GLUE),$(1)),$(ROOT)/pnr/glue_ports.py)
pnr_goals     = finish $(if $(filter $(PNR_BLOCKS),$(1)),generate_abstract)

# The glue keeps its own cells, and the units' pins that meet them become
# its ports, timed at the port delays of every unit
pnr_prepare = $(if $(filter $(PNR_GLUE),$(1)),mkdir -p $(PNR_GLUE_CUT) && $(ROOT)/pnr/glue_ports.py \
  --netlist $(SYNTH_BUILD)/$(1)/$(call synth_top,$(1)).v --top $(call synth_top,$(1)) --name pri_glue \
  $(addprefix --box ,$(call synth_boxes,$(1))) $(addprefix --lef ,$(SYNTH_LEFS)) \
  --glue $(PNR_GLUE_CUT)/pri_glue.v --joined $(PNR_GLUE_CUT)/joined.v > $(PNR_GLUE_CUT)/cut.log 2>&1 \
  || { cat $(PNR_GLUE_CUT)/cut.log; exit 1; },true)

.PHONY: pnr pnr-check-tools $(addprefix pnr-,$(PNR_ALL))

pnr-check-tools:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(LAYPNR)" || { echo "FAIL pnr: laypnr not found"; exit 1; }

# The flow's own make runs in the unit's folder with laypnr in place of
# openroad and the synthesized netlist in place of its synthesis step. The
# outer make's flags are kept from it. A failed run leaves its log and exit
# code but no stamp.
define pnr_rule
$(PNR_BUILD)/$(1)/stamp: $(SYNTH_BUILD)/$(1)/stamp $(PNR_SETTINGS) $(call pnr_needs,$(1)) | pnr-check-tools
	rm -rf $(PNR_BUILD)/$(1)
	mkdir -p $(PNR_BUILD)/$(1)
	$(call pnr_prepare,$(1))
	cd $(PNR_BUILD)/$(1) && start=$$$$(date +%s) \
	  && { env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL WIRING_CHECK_TCL=$(PNR_WIRING) timeout $(PNR_TIMEOUT) \
	         make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$(1) \
	         PNR_TOP=$(call pnr_top,$(1)) PNR_BLOCK_DIR=$(call pnr_block_dir,mont_half) \
	         WORK_HOME=$(PNR_BUILD)/$(1) SYNTH_NETLIST_FILES=$(call pnr_netlist,$(1)) \
	         OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) $(call pnr_goals,$(1)) > flow.log 2>&1; \
	       echo $$$$? > rc.txt; } \
	  && echo $$$$(( $$$$(date +%s) - start )) > runtime.txt \
	  && if [ "$$$$(cat rc.txt)" = 0 ]; then touch $$@; fi
endef
$(foreach unit,$(PNR_ALL),$(eval $(call pnr_rule,$(unit))))

$(addprefix pnr-,$(PNR_ALL)): pnr-%: $(PNR_BUILD)/%/stamp
	$(PNR_REPORT) --subset $(PNR_BUILD)/$*

# Every unit runs, also after one fails, PNR_JOBS at a time, and the summary
# reads them all. A PNR_UNITS other than the whole set is a subset run, which
# never prints the pass of the whole layout.
PNR_JOBS ?= 1
pnr_subset = $(if $(filter-out $(sort $(PNR_UNITS)),$(PNR_ALL))$(filter-out $(PNR_ALL),$(PNR_UNITS)),--subset)

pnr:
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) \
	  $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/stamp)
	@$(PNR_REPORT) $(pnr_subset) $(addprefix --expect ,$(PNR_ALL)) $(addprefix $(PNR_BUILD)/,$(PNR_UNITS)) \
	  > $(PNR_BUILD)/summary.txt; status=$$?; cat $(PNR_BUILD)/summary.txt; exit $$status

# =============================================================================
# Equivalence of the routed netlists
# =============================================================================

# eqcheck proves each unit's routed netlist against a reference written from
# its RTL, with the RAM macros compared at their pins. It runs in the unit's
# eq folder with its inputs one folder below, and only exit 0 passes.
EQCHECK        ?= eqcheck
EQ_TIMEOUT     ?= 3600
EQ_LIBS        := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EQ_DEFINES     := $(addprefix -D ,$(SYNTH_DEFINES))
eq_sources      = $(filter-out %.svh,$(call synth_srcs,$(call eq_base,$(1))))

# The top's glue is proved twice, with the units as black boxes on both
# sides: its synthesized netlist (glue-synth), from which the layout's glue
# is cut, and its layout (glue), joined again to the unit instances that
# were cut out before the layout. The routed gate-level runs join the same.
EQ_GLUE_SYNTH := glue-synth
EQ_ALL        := $(PNR_ALL) $(EQ_GLUE_SYNTH)
eq_base     = $(if $(filter $(EQ_GLUE_SYNTH),$(1)),$(PNR_GLUE),$(1))
eq_dir      = $(if $(filter $(EQ_GLUE_SYNTH),$(1)),$(SYNTH_BUILD)/$(PNR_GLUE),$(PNR_BUILD)/$(1))
eq_netlist  = $(if $(filter $(EQ_GLUE_SYNTH),$(1)),$(SYNTH_BUILD)/$(PNR_GLUE)/$(call synth_top,$(PNR_GLUE)).v, \
                $(if $(filter $(PNR_GLUE),$(1)),$(PNR_GLUE_CUT)/joined.v) \
                $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v)
eq_after    = $(if $(filter $(EQ_GLUE_SYNTH),$(1)),$(SYNTH_BUILD)/$(PNR_GLUE)/stamp,$(PNR_BUILD)/$(1)/stamp)

.PHONY: eq $(addprefix eq-,$(EQ_ALL))

# The reference keeps the x of the RTL where its findings name one, and the
# job then lets an x of the reference match any value
define eq_rule
$(call eq_dir,$(1))/eq/stamp: $(call eq_after,$(1)) $(call eq_sources,$(1))
	rm -rf $(call eq_dir,$(1))/eq
	mkdir -p $(call eq_dir,$(1))/eq/in
	cd $(call eq_dir,$(1))/eq && $(GATESYN) ref --top $(call synth_top,$(call eq_base,$(1))) $(addprefix --lib ,$(EQ_LIBS)) \
	  $(addprefix --blackbox ,$(call synth_boxes,$(call eq_base,$(1)))) \
	  $(addprefix -G ,$(call synth_parameters,$(call eq_base,$(1)))) \
	  -I $(ROOT)/rtl $(EQ_DEFINES) --findings in/findings.txt -o in/ref.v $(call eq_sources,$(1)) \
	  > ref.log 2>&1
	cat $(call eq_netlist,$(1)) > $(call eq_dir,$(1))/eq/in/net.v
	cd $(call eq_dir,$(1))/eq && { \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call synth_top,$(call eq_base,$(1)))'"; \
	  echo "verilog_design2_top: '$(call synth_top,$(call eq_base,$(1)))'"; \
	  echo "liberty_files: [$$$$(echo $(EQ_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  if grep -Eq '^(x|undriven|full_case|parallel_case) ' in/findings.txt; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: report.json"; \
	} > job.yaml
	cd $(call eq_dir,$(1))/eq && { timeout $$$$(( $(EQ_TIMEOUT) + 300 )) $(EQCHECK) --config job.yaml \
	    > eqcheck.log 2>&1; echo $$$$? > rc.txt; } \
	  && if [ "$$$$(cat rc.txt)" = 0 ]; then touch $$@; fi
endef
$(foreach unit,$(EQ_ALL),$(eval $(call eq_rule,$(unit))))

# A unit passes only with exit 0 and the verdict line of its log
eq_verdict = echo "$(1): exit $$(cat $(call eq_dir,$(1))/eq/rc.txt 2>/dev/null || echo none), \
  $$(grep -o 'Verdict: .*' $(call eq_dir,$(1))/eq/eqcheck.log 2>/dev/null | cut -c1-160 || echo no verdict)"

$(addprefix eq-,$(EQ_ALL)): eq-%:
	-@$(MAKE) --no-print-directory $(call eq_dir,$*)/eq/stamp
	@$(call eq_verdict,$*)
	@test -f $(call eq_dir,$*)/eq/stamp || { echo "FAIL eq-$*"; exit 1; }
	@echo "PASS eq-$*"

eq:
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) \
	  $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/eq/stamp)
	@status=0; for unit in $(PNR_UNITS); do \
	  $(call eq_verdict,$$unit); test -f $(PNR_BUILD)/$$unit/eq/stamp || status=1; \
	done; if [ $$status = 0 ]; then echo "PASS eq"; else echo "FAIL eq"; exit 1; fi
