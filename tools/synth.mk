# =============================================================================
# synth.mk : gatesyn synthesis and timing, units and design
# =============================================================================

GATESYN       ?= gatesyn
SYNTH_THREADS ?= 2
SYNTH_TIMEOUT ?= 5400
SYNTH_BUILD   := $(BUILD)/synth
# Share of the clock period that synthesis builds for (section 2 of the
# synthesis document)
SYNTH_AIM     := 0.95

# =============================================================================
# Platform files
# =============================================================================

# ASAP7 slow corner, RVT. Cell libraries come first so that the time unit is
# ps, then the RAM macros that the RAM wrapper places.
SYNTH_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LEF_DIR  := $(SYNTH_PLATFORM)/lef
SYNTH_GROUPS   := AO INVBUF OA SEQ SIMPLE
SYNTH_MACROS   := fakeram7_256x34

SYNTH_CELL_LIBS  := $(foreach group,$(SYNTH_GROUPS),$(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(wildcard $(SYNTH_LIB_DIR)/$(macro).lib))
SYNTH_LEFS       := $(wildcard $(SYNTH_LEF_DIR)/asap7_tech_1x_*.lef) \
                    $(wildcard $(SYNTH_LEF_DIR)/asap7sc7p5t_28_R_1x_*.lef) \
                    $(foreach macro,$(SYNTH_MACROS),$(wildcard $(SYNTH_LEF_DIR)/$(macro).lef))

# Cells that the platform's layout flow does not use
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DEFINES  := PRI_NO_ASSERT PRI_USE_MACROS
SYNTH_SDC      := $(ROOT)/syn/primrose_pka.sdc

SYNTH_SCRIPTS := $(ROOT)/tools/synth.tcl $(SYNTH_SDC)

# =============================================================================
# Units and design
# =============================================================================

SYNTH_UNITS := $(sort $(patsubst $(ROOT)/rtl/pri_%.f,%,$(wildcard $(ROOT)/rtl/pri_*.f)))

# Parts of the array for its layout: the half engine, and the front end with
# both halves as black boxes. Both read the array's file list.
SYNTH_PARTS          := mont_half mont_front
part_top_mont_half   := pri_mont_half
part_top_mont_front  := pri_mont
part_boxes_mont_front := pri_mont_half

SYNTH_RUNS := $(SYNTH_UNITS) $(SYNTH_PARTS) primrose_pka

# The guard is synthesized with the number of halt copies that the top gives
# it, read from the top, since its default of one is not the product's
TOP_HALT_COPIES := $(shell sed -n 's/^ *localparam int unsigned NumHalt *= *\([0-9][0-9]*\);.*/\1/p' \
                     $(ROOT)/rtl/primrose_pka.sv)
unit_parameters_guard := NumHalt=$(TOP_HALT_COPIES)
unit_inputs_guard     := $(ROOT)/rtl/primrose_pka.sv

# The top's own logic with every laid-out unit a black box. The glue's
# layout is cut from this netlist, so make pnr runs it; make synth does not,
# because the whole design holds the same logic.
SYNTH_GLUE       := glue
part_top_glue    := primrose_pka
part_boxes_glue  := $(addprefix pri_,csr dma ecc guard key malu mexp mont opmem recode ring)

synth_top   = $(or $(part_top_$(1)),$(if $(filter primrose_pka,$(1)),primrose_pka,pri_$(1)))
synth_list  = $(ROOT)/rtl/$(if $(filter $(SYNTH_PARTS),$(1)),pri_mont,$(call synth_top,$(1))).f
synth_boxes = $(part_boxes_$(1))
synth_parameters = $(unit_parameters_$(1))
synth_srcs  = $(addprefix $(ROOT)/,$(shell grep -v '^+' $(call synth_list,$(1)))) \
              $(wildcard $(ROOT)/rtl/*.svh)

SYNTH_ENV := SYNTH_ROOT='$(ROOT)' \
             SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
             SYNTH_LEFS='$(SYNTH_LEFS)' \
             SYNTH_SDC='$(SYNTH_SDC)' \
             SYNTH_DEFINES='$(SYNTH_DEFINES)' \
             SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
             SYNTH_THREADS='$(SYNTH_THREADS)' \
             SYNTH_AIM='$(SYNTH_AIM)'

.PHONY: synth synth-design synth-glue synth-check-platform $(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_PARTS))

synth-check-platform:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@test $(words $(SYNTH_CELL_LIBS)) -eq $(words $(SYNTH_GROUPS)) \
	  || { echo "FAIL synth: expected one SS RVT library per group $(SYNTH_GROUPS), found: $(notdir $(SYNTH_CELL_LIBS))"; exit 1; }
	@test $(words $(SYNTH_MACRO_LIBS)) -eq $(words $(SYNTH_MACROS)) \
	  || { echo "FAIL synth: macro Liberty missing for $(SYNTH_MACROS)"; exit 1; }
	@test $(words $(SYNTH_LEFS)) -eq $(words 1 2 $(SYNTH_MACROS)) \
	  || { echo "FAIL synth: LEF files missing, found: $(notdir $(SYNTH_LEFS))"; exit 1; }
	@test -n "$(TOP_HALT_COPIES)" \
	  || { echo "FAIL synth: the number of halt copies was not found in rtl/primrose_pka.sv"; exit 1; }

# One run per top. A failed run leaves its log and exit code for the summary
# but no stamp, so the next call runs it again.
define synth_rule
$(SYNTH_BUILD)/$(1)/stamp: $(call synth_srcs,$(1)) $(call synth_list,$(1)) $(unit_inputs_$(1)) $(SYNTH_SCRIPTS) \
    | synth-check-platform
	rm -rf $(SYNTH_BUILD)/$(1)
	mkdir -p $(SYNTH_BUILD)/$(1)
	printf 'top %s\nlist %s\nboxes %s\nparameters %s\n' $(call synth_top,$(1)) $(call synth_list,$(1)) \
	  '$(call synth_boxes,$(1))' '$(call synth_parameters,$(1))' > $(SYNTH_BUILD)/$(1)/run.txt
	cd $(SYNTH_BUILD)/$(1) && start=$$$$(date +%s) \
	  && { $(SYNTH_ENV) SYNTH_BOXES='$(call synth_boxes,$(1))' \
	       SYNTH_PARAMETERS='$(call synth_parameters,$(1))' timeout $(SYNTH_TIMEOUT) $(GATESYN) \
	         $(ROOT)/tools/synth.tcl $(call synth_top,$(1)) $(call synth_list,$(1)) $(SYNTH_BUILD)/$(1) \
	         > log.txt 2>&1; \
	       echo $$$$? > rc.txt; } \
	  && echo $$$$(( $$$$(date +%s) - start )) > runtime.txt \
	  && if [ "$$$$(cat rc.txt)" = 0 ]; then touch $$@; fi
endef
$(foreach run,$(SYNTH_RUNS) $(SYNTH_GLUE),$(eval $(call synth_rule,$(run))))

$(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_PARTS)): synth-%: $(SYNTH_BUILD)/%/stamp
	$(ROOT)/tools/synth_report.py --root $(ROOT) $(SYNTH_BUILD)/$*

# Whole design alone
synth-design: $(SYNTH_BUILD)/primrose_pka/stamp
	$(ROOT)/tools/synth_report.py --root $(ROOT) $(SYNTH_BUILD)/primrose_pka

# Top-level glue alone
synth-glue: $(SYNTH_BUILD)/glue/stamp
	$(ROOT)/tools/synth_report.py --root $(ROOT) $(SYNTH_BUILD)/glue

# Every unit, the parts of the array, then the whole design, with one summary. The runs go one after
# another even under make -j, so the machine sees SYNTH_THREADS threads.
.NOTPARALLEL: synth
synth: $(foreach run,$(SYNTH_RUNS),$(SYNTH_BUILD)/$(run)/stamp)
	$(ROOT)/tools/synth_report.py --root $(ROOT) --summary $(SYNTH_BUILD)/summary.txt \
	  $(addprefix $(SYNTH_BUILD)/,$(SYNTH_RUNS))
