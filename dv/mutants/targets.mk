# =============================================================================
# targets.mk : shorter test targets for the mutant rows
# =============================================================================

# Each target builds one configuration of its unit testbench, from the unit
# fragment's own rule, and runs the tests that kill the unit's rows

.PHONY: test-pri_ring-mutant test-pri_ring-store-mutant test-pri_compute-mutant \
  test-pri_compute-width-mutant test-pri_mont-mutant

# Ring on the product package. The weights test kills every ring row of the
# table, while several other tests run to their cycle bound on a broken ring.
RING_MUTANT_TESTS ?= weights

test-pri_ring-mutant: $(RING_BUILD)/ring/Vtb_pri_ring
	cd $(RING_BUILD) && status=0; \
	for test in $(RING_MUTANT_TESTS); do \
	  ./ring/Vtb_pri_ring +verilator+rand+reset+2 +verilator+seed+$(RING_SEED) \
	    +seed=$(RING_SEED) +test=$$test +config=product || status=1; \
	done; exit $$status

# Store stage of the ring on the same build. These tests expire the watchdog
# around the result writes, abort a job in the store, and refuse either half
# of a signature, so they reach the wipe states that the weights test never
# enters. Together they run in about two seconds.
RING_STORE_MUTANT_TESTS ?= watchdog watchdog_store curve abort

test-pri_ring-store-mutant: $(RING_BUILD)/ring/Vtb_pri_ring
	cd $(RING_BUILD) && status=0; \
	for test in $(RING_STORE_MUTANT_TESTS); do \
	  ./ring/Vtb_pri_ring +verilator+rand+reset+2 +verilator+seed+$(RING_SEED) \
	    +seed=$(RING_SEED) +test=$$test +config=product || status=1; \
	done; exit $$status

# Sequencer steps. The public steps leave the private-key path idle, so the
# RSA_CRT 1024 step runs as well. Its jobs (about 54,600 cycles) are the
# longest, so the job watchdog is cut from six million cycles to 240,000 to
# keep a hung row short.
COMPUTE_MUTANT_STEPS   ?= RSA_PUB,MOD_MUL,MOD_RED,RSA_CRT_1024
COMPUTE_MUTANT_TIMEOUT ?= 240000

test-pri_compute-mutant: $(COMPUTE_BUILD)/obj/Vtb_compute
	cd $(COMPUTE_BUILD) && ./obj/Vtb_compute +verilator+rand+reset+2 \
	  +verilator+seed+$(COMPUTE_SEED) +steps=$(COMPUTE_MUTANT_STEPS) \
	  +job_timeout=$(COMPUTE_MUTANT_TIMEOUT)

# Window width on the same build. A wrong width still gives the right result,
# so only the table check of the window width step sees it, and the MOD_INV
# step adds the modulus whose N - 2 is one bit shorter than N.
COMPUTE_WIDTH_MUTANT_STEPS ?= MOD_INV,Window_width

test-pri_compute-width-mutant: $(COMPUTE_BUILD)/obj/Vtb_compute
	cd $(COMPUTE_BUILD) && ./obj/Vtb_compute +verilator+rand+reset+2 \
	  +verilator+seed+$(COMPUTE_SEED) +steps=$(COMPUTE_WIDTH_MUTANT_STEPS) \
	  +job_timeout=$(COMPUTE_MUTANT_TIMEOUT)

# Montgomery array on the unit's own builds. A fragment with a single array
# build names it MONT_BIN and runs it through mont_seed, which also runs the
# array joined with the ALU (MONT_ALU_BIN) where the fragment has that build,
# and the earlier fragment has a full-width build beside two narrow ones.
ifdef MONT_BIN
test-pri_mont-mutant: $(MONT_BIN) $(MONT_ALU_BIN)
	status=0; $(call mont_seed,$(MONT_SEED),$(MONT_COMMANDS),1) exit $$status
else
test-pri_mont-mutant: $(MONT_BUILD)/full/Vtb_mont
	cd $(MONT_BUILD) && ./full/Vtb_mont $(MONT_RUN) +products=$(MONT_PRODUCTS)
endif
