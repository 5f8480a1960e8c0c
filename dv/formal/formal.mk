# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := mont_k2_idle_table ring mont_k2_chain mont_k2_nprime mont_identity_k2 \
                  mont_lane
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))
# Proofs that take longer than ten minutes, those at four digits in blocks
# of two, those that multiply in the lanes, the cover run of the table proof
# and the planted faults run in make formal-long, outside CI
FORMAL_LONG_PROOFS := mont_k2_table_cover mont_k2_table mont_k4_table mont_k2_s4_table mont_identity_k2_s4 mont_k2_idle mont_identity_k4 mont_k4 mont_k2
# Proofs whose .sby file holds several tasks, each of which must pass
FORMAL_TASK_PROOFS := mul_tile mul64
FORMAL_LONG    := $(addprefix formal-,$(FORMAL_LONG_PROOFS) $(FORMAL_TASK_PROOFS)) \
                  formal-mont_quotient_k4 formal-faults
# Run by hand, outside CI
FORMAL_EXTRA   := formal-ring_cover $(addprefix formal-,$(FORMAL_LONG_PROOFS))
SBY            ?= sby

# Unit file list that each proof reads its RTL from
FORMAL_LIST_ring    := pri_ring.f
FORMAL_LIST_ring_cover := pri_ring.f
FORMAL_LIST_mont_k4 := pri_mont.f
FORMAL_LIST_mont_k2 := pri_mont.f
FORMAL_LIST_mont_k2_idle := pri_mont.f
FORMAL_LIST_mont_k2_idle_table := pri_mont.f
FORMAL_LIST_mont_k2_table_cover := pri_mont.f
FORMAL_LIST_mont_lane := pri_mont.f
FORMAL_LIST_mont_k2_s4_table := pri_mont.f
FORMAL_LIST_mont_identity_k2_s4 := pri_mont.f
FORMAL_LIST_mont_k2_table := pri_mont.f
FORMAL_LIST_mont_k4_table := pri_mont.f
FORMAL_LIST_mont_k2_nprime := pri_mont.f
FORMAL_LIST_mont_k2_chain  := pri_mont.f
FORMAL_LIST_mont_identity_k2 := pri_mont.f
FORMAL_LIST_mont_identity_k4 := pri_mont.f
FORMAL_LIST_mul_tile := pri_mont.f
FORMAL_LIST_mul64 := pri_mont.f

.PHONY: formal formal-long formal-faults $(FORMAL_TARGETS) $(FORMAL_EXTRA) \
  $(addprefix formal-,$(FORMAL_TASK_PROOFS)) formal-mont_quotient_k4 test-fv_ring test-fv_mont

# Every proof runs, longest first, and a failed proof that is not in the
# known-failures list fails the target
formal:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(FORMAL_TARGETS)

formal-long:
	TEST_PARALLEL=$(TEST_PARALLEL) $(ROOT)/dv/run_tests.sh $(FORMAL_LONG)

# The .sby file of a proof takes its RTL from the unit file list, so that a
# file added to the unit needs no edit here
$(FORMAL_BUILD)/%.sby: $(FORMAL_DIR)/%.sby $(ROOT)/rtl/pri_ring.f $(ROOT)/rtl/pri_mont.f
	@mkdir -p $(FORMAL_BUILD)
	@list=$(ROOT)/rtl/$(FORMAL_LIST_$*); \
	  names=$$(sed -n 's|^rtl/||p' $$list | tr '\n' ' '); \
	  files=$$(sed -n "s|^rtl/|$(ROOT)/rtl/|p" $$list | tr '\n' ' '); \
	  test -n "$$names" || { echo "FAIL formal-$*: no RTL in $$list"; exit 1; }; \
	  awk -v root="$(ROOT)" -v names="$$names" -v files="$$files" \
	    '{ gsub("@ROOT@", root); gsub("@RTL_NAMES@", names) } \
	     /^@RTL_FILES@$$/ { n = split(files, list, " "); \
	                        for (i = 1; i <= n; i++) print list[i]; next } { print }' \
	    $< > $@

# A proof passes only on the PASS status of its run. The time limit and the
# depth are those of the .sby file, and a failed, undecided or timed-out run,
# or an error in the set-up, fails the target with the last step it reached.
$(FORMAL_TARGETS) $(FORMAL_EXTRA): formal-%: $(FORMAL_BUILD)/%.sby
	@rm -rf $(FORMAL_BUILD)/$*
	@depth=$$(sed -n 's/^depth[[:space:]]*//p' $<); \
	  limit=$$(sed -n 's/^timeout[[:space:]]*//p' $<); \
	  mode=$$(sed -n 's/^mode[[:space:]]*//p' $<); \
	  cd $(FORMAL_BUILD) && \
	  if $(SBY) -d $(FORMAL_BUILD)/$* $< > $(FORMAL_BUILD)/$*.log 2>&1 && \
	     grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	    grep 'summary:' $(FORMAL_BUILD)/$*.log; \
	    echo "MEASURE formal_$*_depth $$depth"; \
	    if [ "$$mode" = prove ]; then \
	      grep -q 'successful proof by k-induction' $(FORMAL_BUILD)/$*.log || \
	        { echo "FAIL formal-$*: no induction result in the log"; exit 1; }; \
	      echo "PASS formal-$*: unbounded proof by k-induction of length $$depth"; \
	    elif [ "$$mode" = cover ]; then \
	      grep 'reached cover statement' $(FORMAL_BUILD)/$*.log; \
	      echo "PASS formal-$*: every cover statement reached within depth $$depth"; \
	    else \
	      echo "PASS formal-$*: bounded proof to depth $$depth"; \
	    fi; \
	  else \
	    tail -n 20 $(FORMAL_BUILD)/$*.log; \
	    status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log); \
	    step=$$(sed -n -e 's/.*Checking assertions in step \([0-9]*\).*/\1/p' \
	      -e 's/.*engine_0: \([0-9]*\) + : Var.*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	    echo "MEASURE formal_$*_step $${step:-none}"; \
	    echo "FAIL formal-$*: $${status:-no result} at step $${step:-none} of $$depth," \
	      "time limit $$limit s"; \
	    exit 1; \
	  fi

# Each task of a task proof runs in its own folder, and the proof passes
# only when every task listed in its .sby file ends with status PASS
$(addprefix formal-,$(FORMAL_TASK_PROOFS)): formal-%: $(FORMAL_BUILD)/%.sby
	@tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;p}' $<); \
	  test -n "$$tasks" || { echo "FAIL formal-$*: no tasks in $<"; exit 1; }; \
	  failed=""; \
	  for task in $$tasks; do \
	    rm -rf $(FORMAL_BUILD)/$*_$$task; \
	    start=$$(date +%s); \
	    if (cd $(FORMAL_BUILD) && $(SBY) -d $(FORMAL_BUILD)/$*_$$task $< $$task \
	          > $(FORMAL_BUILD)/$*_$$task.log 2>&1) && \
	       grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*_$$task.log; then \
	      echo "PASS formal-$*: task $$task in $$(( $$(date +%s) - start )) s"; \
	    else \
	      tail -n 5 $(FORMAL_BUILD)/$*_$$task.log; \
	      status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*_$$task.log); \
	      echo "FAIL formal-$*: task $$task ended with $${status:-no result}"; \
	      failed="$$failed $$task"; \
	    fi; \
	  done; \
	  if [ -n "$$failed" ]; then echo "FAIL formal-$*: tasks$$failed"; exit 1; fi; \
	  echo "PASS formal-$*: every task passed"

# Exhaustive check of the first-block quotient of the block size 4 reference
# over every low sum and every odd low block of N, 2^31 cases, shared among
# QUOTIENT_THREADS threads. The simulator build has no coverage counters,
# since the run is one long loop.
FV_QUOTIENT_BUILD := $(BUILD)/fv_quotient
QUOTIENT_THREADS  ?= $(JOBS)

$(FV_QUOTIENT_BUILD)/Vfv_mont_reference: $(FORMAL_DIR)/fv_mont_reference.sv \
    $(FORMAL_DIR)/tb_mont_quotient.cpp
	mkdir -p $(FV_QUOTIENT_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 -O3 $(VFLAGS_PLAIN) \
	  dv/formal/fv_mont_reference.sv --top-module fv_mont_reference -GDigitW=4 -GBlockDigits=4 \
	  -GWords=5 -GTableProducts=0 --Mdir $(FV_QUOTIENT_BUILD) -CFLAGS -std=c++17 -CFLAGS -O2 \
	  $(FORMAL_DIR)/tb_mont_quotient.cpp

formal-mont_quotient_k4: $(FV_QUOTIENT_BUILD)/Vfv_mont_reference
	$(FV_QUOTIENT_BUILD)/Vfv_mont_reference +threads=$(QUOTIENT_THREADS)

# Each planted fault runs a table proof of block size two, or a part of a
# multiplier proof, on a copy of the RTL and must make it fail
formal-faults: $(FORMAL_DIR)/run_faults.sh $(FORMAL_DIR)/mont_k2_idle_table.sby \
    $(FORMAL_DIR)/mont_k2_s4_table.sby $(FORMAL_DIR)/mul_tile.sby $(FORMAL_DIR)/mul64.sby
	SBY=$(SBY) $(FORMAL_DIR)/run_faults.sh

# The harness's concurrent form, run in the simulator under random stimulus
# that keeps to the assumptions. The ring's own assertions are on as well.
FV_RING_SIM_BUILD := $(BUILD)/fv_ring
FV_RING_SIM_SEED  ?= 3

$(FV_RING_SIM_BUILD)/obj/Vtb_fv_ring: $(FORMAL_DIR)/fv_ring.sv $(FORMAL_DIR)/tb_fv_ring.sv \
    $(FORMAL_DIR)/tb_fv_ring.cpp $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_ring.f)
	mkdir -p $(FV_RING_SIM_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) \
	  -f rtl/pri_ring.f dv/formal/fv_ring.sv dv/formal/tb_fv_ring.sv --top-module tb_fv_ring \
	  --Mdir $(FV_RING_SIM_BUILD)/obj -CFLAGS -std=c++17 $(FORMAL_DIR)/tb_fv_ring.cpp

test-fv_ring: $(FV_RING_SIM_BUILD)/obj/Vtb_fv_ring
	cd $(FV_RING_SIM_BUILD) && ./obj/Vtb_fv_ring +verilator+rand+reset+2 \
	  +verilator+seed+$(FV_RING_SIM_SEED) +cycles=400000

UNIT_TESTS += test-fv_ring

# The array harness's concurrent form, on random operands below N with N'
# written into context 0 after reset, as the proofs assume. Context 1 of the
# two-digit-block instance issues at random. The half's own assertions are
# on as well.
FV_MONT_SIM_BUILD := $(BUILD)/fv_mont
FV_MONT_SIM_SEED  ?= 5
FV_MONT_CONFIGS   := k2:2:4:12:3:1:90 k4:4:8:8:5:0:118
FV_MONT_RTL       := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/pri_mont.f)

define fv_mont_build
$(FV_MONT_SIM_BUILD)/$(1)/Vfv_mont_core: $(FORMAL_DIR)/fv_mont_core.sv $(FORMAL_DIR)/fv_mont_reference.sv \
    $(FORMAL_DIR)/tb_fv_mont.cpp $(FV_MONT_RTL)
	mkdir -p $(FV_MONT_SIM_BUILD)/$(1)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 2 $(VFLAGS_COMMON) --public-flat-rw \
	  -f rtl/pri_mont.f dv/formal/fv_mont_reference.sv dv/formal/fv_mont_core.sv \
	  --top-module fv_mont_core -GBlockDigits=$(2) -GLanes=$(3) -GMaxDigits=$(4) -GWords=$(5) \
	  -GMode=0 -GOther=$(6) -GDoneBound=$(7) --Mdir $(FV_MONT_SIM_BUILD)/$(1) -CFLAGS -std=c++17 \
	  -CFLAGS -DBLOCK_DIGITS=$(2) -CFLAGS -DWORDS=$(5) -CFLAGS -DDONE_BOUND=$(7) $(FORMAL_DIR)/tb_fv_mont.cpp
endef

fv_mont_field = $(word $(2),$(subst :, ,$(1)))
$(foreach c,$(FV_MONT_CONFIGS),$(eval $(call fv_mont_build,$(call fv_mont_field,$(c),1),$(call fv_mont_field,$(c),2),$(call fv_mont_field,$(c),3),$(call fv_mont_field,$(c),4),$(call fv_mont_field,$(c),5),$(call fv_mont_field,$(c),6),$(call fv_mont_field,$(c),7))))

test-fv_mont: $(foreach c,$(FV_MONT_CONFIGS),$(FV_MONT_SIM_BUILD)/$(call fv_mont_field,$(c),1)/Vfv_mont_core)
	status=0; \
	  for config in $(foreach c,$(FV_MONT_CONFIGS),$(call fv_mont_field,$(c),1)); do \
	    $(FV_MONT_SIM_BUILD)/$$config/Vfv_mont_core +verilator+rand+reset+2 \
	      +verilator+seed+$(FV_MONT_SIM_SEED) +seed=$(FV_MONT_SIM_SEED) || status=1; \
	  done; \
	  exit $$status

UNIT_TESTS += test-fv_mont
