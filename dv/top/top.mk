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
# Curve model, curve corpus and the OpenSSL curve checks
TOP_MODEL   += $(ROOT)/dv/model/pri_curve.cpp $(ROOT)/dv/model/curve_corpus.cpp \
  $(ROOT)/dv/model/curve_openssl.cpp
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

# Regression list, the CI share, longest first so that the side-by-side
# runs end together
TOP_REGRESSION := \
  rings private_checks private_sizes crt_spread perf_crt2048 \
  reset_traffic watchdog raw_ops backpressure rsa_pub abort axi_errors corners \
  private_write_error key_port private_entropy irq_race record_error validation \
  input_checks rsa_pub_keys width_limit perf_rsa2048 perf_rsa1024 smoke registers

# Longer sweeps, run on their own
TOP_EXTENDED := rsa_pub_sweep raw_sweep widths width_limit_sweep backpressure_long corpus

# Long runs split into shards, one process each, whose logs are combined and
# checked as one test. NAME/N in a list runs N shards of NAME.
SHARDS         ?= 6
SHARD_PARALLEL ?= 4
TOP_RESUME     ?= 0

TOP_LONG := \
  private_sizes_long/$(SHARDS) crt_spread_50/$(SHARDS) crt_spread_odd_20/3 private_corners private_carry private_keyload \
  private_abort corpus_private corpus_1 corpus_2 private_blinding private_operand_long ct_trace/3 \
  corpus_full/$(SHARDS) gate_set
# Fault injection needs a build of its own, so it stays out of the CI share
TOP_FAULT_LONG := fault_smoke fault_writeback fault_halt_garner fault_crt_300/$(SHARDS) fault_dh/$(SHARDS)

# Curve operations, longest first and ahead of the other tests
TOP_ECC_REGRESSION := ecc_retry ecc_checks perf_ecdsa256 ecc_edge_clear_ecdh perf_x25519
TOP_ECC_LONG       := ecc_spread/$(SHARDS) ecc_curves/$(SHARDS)
TOP_ECC_LONG       += ecc_pool corpus_curve ecc_points ecc_smoke
TOP_ECC_LONG       += ecc_edge_scalars_p521 ecc_edge_scalars_p384 ecc_edge_abort ecc_edge_widths
TOP_ECC_LONG       += ecc_edge_scalars_p256 ecc_edge_clear_sign ecc_edge_reload_sign ecc_edge_width_p256
TOP_ECC_LONG       += perf_ecdsa256_width
TOP_ECC_FAULT_LONG := fault_ecc_300/$(SHARDS) fault_ecc_smoke
TOP_REGRESSION     := $(TOP_ECC_REGRESSION) $(TOP_REGRESSION)
TOP_LONG           := $(TOP_ECC_LONG) $(TOP_LONG)
TOP_FAULT_LONG     += $(TOP_ECC_FAULT_LONG)

# Stops, pool holds and key loads at their timing edges
TOP_REGRESSION += store_watchdog pool_hold compute_stop key_reject_run store_zero_refused \
  sign_zero_refused
TOP_LONG       += store_watchdog_sign compute_stop_long

# Window width by exponent length and by the stage that takes WIDTH
TOP_REGRESSION += width_stage_race width_mod_inv_edge width_leading_zeros

# Top-level tests run side by side, each one process
TOP_PARALLEL ?= 2

# Sharded runs of one test, as test-top-NAME-shards
TOP_SHARD_TARGETS := $(addprefix test-top-,$(addsuffix -shards, \
  ecc_spread ecc_curves crt_spread_50 crt_spread_odd_20 ct_trace corpus_full private_sizes_long))
TOP_FAULT_SHARD_TARGETS := $(addprefix test-top-,$(addsuffix -shards, \
  fault_ecc_300 fault_crt_300 fault_dh))

.PHONY: test-top test-top-extended test-top-long test-top-release top-build top-fault-build top-long-build test-top-ecc \
  test-top-ecc-long $(TOP_SHARD_TARGETS) $(TOP_FAULT_SHARD_TARGETS)

UNIT_TESTS += test-top

top-build: $(TOP_BIN)

# =============================================================================
# Fault-injection build
# =============================================================================

# The registers under the array and the operand-memory data path are made
# writable from C++ by a configuration file. Assertions stay out of this
# build because an injected bit may break an invariant on purpose. Files are
# compiled one by one, so a design change recompiles only the files it
# touches, and the fast code at -O2 as in the long-run build.
TOP_FAULT_OBJ := $(TOP_BUILD)/fault
TOP_FAULT_BIN := $(TOP_FAULT_OBJ)/Vprimrose_pka
TOP_FAULT_SOURCES := $(TOP_SOURCES) $(sort $(wildcard $(TOP_DIR)/fault/*.cpp)) $(TOP_DIR)/trace/opmem_requests.cpp

top-fault-build: $(TOP_FAULT_BIN)

$(TOP_FAULT_BIN): $(TOP_FAULT_SOURCES) $(TOP_HEADERS) $(TOP_MODEL) $(wildcard $(ROOT)/dv/model/*.h) \
    $(TOP_RTL_DEPS) $(TOP_DIR)/fault/fault.vlt
	mkdir -p $(TOP_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build --vpi -j $(JOBS) --x-assign unique --x-initial unique \
	  --output-groups 0 -Wno-fatal --top-module primrose_pka $(TOP_DIR)/fault/fault.vlt $(TOP_RTL_ARGS) \
	  -Mdir $(TOP_FAULT_OBJ) -MAKEFLAGS OPT_FAST=-O2 \
	  -CFLAGS "-std=c++17 -DTOP_FAULT -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_FAULT_SOURCES) $(TOP_MODEL) -o Vprimrose_pka

# =============================================================================
# Long-run build
# =============================================================================

# The long runs and the request-trace test use a build of their own, with
# assertions on, no coverage counters and the fast code at -O2, which runs
# faster than the coverage build. The operand-memory request port is made
# readable from C++ for the trace test. Nothing is written through it.
TOP_LONG_OBJ     := $(TOP_BUILD)/long
TOP_LONG_BIN     := $(TOP_LONG_OBJ)/Vprimrose_pka
TOP_LONG_SOURCES := $(TOP_SOURCES) $(sort $(wildcard $(TOP_DIR)/trace/*.cpp))

top-long-build: $(TOP_LONG_BIN)

$(TOP_LONG_BIN): $(TOP_LONG_SOURCES) $(TOP_HEADERS) $(wildcard $(TOP_DIR)/trace/*.h) $(TOP_MODEL) \
    $(wildcard $(ROOT)/dv/model/*.h) $(TOP_RTL_DEPS) $(TOP_DIR)/trace/trace.vlt
	mkdir -p $(TOP_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS_PLAIN) -Wno-fatal \
	  --top-module primrose_pka $(TOP_DIR)/trace/trace.vlt $(TOP_RTL_ARGS) -Mdir $(TOP_LONG_OBJ) \
	  -MAKEFLAGS OPT_FAST=-O2 -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" \
	  -LDFLAGS -lcrypto $(TOP_LONG_SOURCES) $(TOP_MODEL) -o Vprimrose_pka

# Fast model code at -O1 and the model's set-up code unoptimised, which
# keeps the whole-design build short
$(TOP_BIN): $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_MODEL) $(wildcard $(ROOT)/dv/model/*.h) $(TOP_RTL_DEPS)
	mkdir -p $(TOP_BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS_COMMON) -Wno-fatal \
	  --top-module primrose_pka $(TOP_RTL_ARGS) -Mdir $(TOP_OBJ) -MAKEFLAGS OPT_FAST=-O1 \
	  -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_SOURCES) $(TOP_MODEL) -o Vprimrose_pka

TOP_RUN = TOP_PARALLEL=$(TOP_PARALLEL) $(TOP_DIR)/run_top.sh $(TOP_BUILD) $(TOP_SEED) "$(TOP_RUNARGS)"

test-top: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $(TOP_REGRESSION)

test-top-extended: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $(TOP_EXTENDED)

test-top-long: $(TOP_LONG_BIN) $(TOP_FAULT_BIN)
	$(TOP_RUN) $(TOP_LONG_BIN) $(TOP_LONG) -- $(TOP_FAULT_BIN) $(TOP_FAULT_LONG)

# Release runs in priority order, RELEASE_PARALLEL processes at a time: the
# target figures, the request trace, the zero-spread runs and the fault
# campaigns of the requirements first, then the other long runs. Each test's
# result is printed as soon as its last shard ends, and a run stopped before
# its end leaves the UNIT lines of its finished units in its shard logs.
# The fault campaigns run as about one shard a process, because every shard
# repeats the fault-free reference and checkpoint runs.
RELEASE_PARALLEL ?= 3
TOP_RELEASE := \
  $(TOP_LONG_BIN) perf_crt2048 perf_ecdsa256 perf_x25519 ct_trace/3 crt_spread_50/7 ecc_spread/12 \
  -- $(TOP_FAULT_BIN) fault_crt_300/3 fault_ecc_300/4 fault_dh/3 fault_writeback fault_halt_garner \
  -- $(TOP_LONG_BIN) ecc_curves/10 ecc_pool ecc_points corpus_curve ecc_edge_reload_sign \
  crt_spread_odd_20/3 private_sizes_long/10 corpus_full/12

test-top-release: $(TOP_LONG_BIN) $(TOP_FAULT_BIN)
	TOP_PARALLEL=$(RELEASE_PARALLEL) $(TOP_DIR)/run_top.sh $(TOP_BUILD) $(TOP_SEED) "$(TOP_RUNARGS)" \
	  $(TOP_RELEASE)

# Curve tests alone
test-top-ecc: $(TOP_BIN)
	$(TOP_RUN) $(TOP_BIN) $(TOP_ECC_REGRESSION)

test-top-ecc-long: $(TOP_LONG_BIN) $(TOP_FAULT_BIN)
	$(TOP_RUN) $(TOP_LONG_BIN) $(TOP_ECC_LONG) -- $(TOP_FAULT_BIN) $(TOP_ECC_FAULT_LONG)

# One long run as its shards, SHARD_PARALLEL at a time. TOP_RESUME=1 keeps
# the shards that passed with the same binary.
TOP_SHARD_RUN = TOP_PARALLEL=$(SHARD_PARALLEL) TOP_RESUME=$(TOP_RESUME) $(TOP_DIR)/run_top.sh \
  $(TOP_BUILD) $(TOP_SEED) "$(TOP_RUNARGS)"

$(TOP_SHARD_TARGETS): test-top-%-shards: $(TOP_LONG_BIN)
	$(TOP_SHARD_RUN) $(TOP_LONG_BIN) $*/$(SHARDS)

$(TOP_FAULT_SHARD_TARGETS): test-top-%-shards: $(TOP_FAULT_BIN)
	$(TOP_SHARD_RUN) $(TOP_FAULT_BIN) $*/$(SHARDS)

# Width measurement alone, from the long-run build
test-top-perf_ecdsa256_width: $(TOP_LONG_BIN)
	cd $(TOP_BUILD) && $(TOP_LONG_BIN) +test=perf_ecdsa256_width +seed=$(TOP_SEED) $(TOP_RUNARGS)

test-top-fault_%: $(TOP_FAULT_BIN)
	cd $(TOP_BUILD) && $(TOP_FAULT_BIN) +test=fault_$* +seed=$(TOP_SEED) $(TOP_RUNARGS)

# The request-trace test exists in the long-run build only
test-top-ct_%: $(TOP_LONG_BIN)
	cd $(TOP_BUILD) && $(TOP_LONG_BIN) +test=ct_$* +seed=$(TOP_SEED) $(TOP_RUNARGS)

test-top-%: $(TOP_BIN)
	cd $(TOP_BUILD) && $(TOP_BIN) +test=$* +seed=$(TOP_SEED) $(TOP_RUNARGS)

# =============================================================================
# Port trace comparison
# =============================================================================

# The harness is built twice with the same test code, once from the RTL of
# commit TRACE_BASE, taken out with git archive, and once from the RTL of
# TRACE_WORK (the work tree unless given). Every test of TRACE_TESTS runs on
# both at one seed and writes every change of every port, and the traces
# must be equal. Outside CI.
TRACE_BASE     ?=
TRACE_WORK     ?= $(ROOT)
TRACE_SEED     ?= $(TOP_SEED)
TRACE_PARALLEL ?= 2
TRACE_LABELS   ?= base work
TRACE_TESTS    ?= private_sizes raw_ops ecc_smoke ecc_checks rings rsa_pub perf_crt2048 watchdog \
  reset_traffic backpressure abort axi_errors perf_x25519 key_port validation input_checks \
  perf_rsa2048 perf_rsa1024 smoke
TRACE_DIR      := $(BUILD)/trace
TRACE_RUNARGS  := +verilator+rand+reset+2 +verilator+seed+$(TRACE_SEED)

TRACE_BASE_SHA := $(if $(TRACE_BASE),$(shell git -C $(ROOT) rev-parse --verify --quiet '$(TRACE_BASE)^{commit}'))
TRACE_BASE_DIR := $(TRACE_DIR)/base-$(TRACE_BASE_SHA)
TRACE_WORK_DIR := $(TRACE_DIR)/work-$(notdir $(abspath $(TRACE_WORK)))

# One harness build from the RTL under folder $(1) into $(2), with assertions
# on, no coverage counters and the fast code at -O2
define trace_build
	mkdir -p $(2)/obj
	cd $(1) && $(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS_PLAIN) -Wno-fatal \
	  --top-module primrose_pka -f rtl/primrose_pka.f -Mdir $(2)/obj -MAKEFLAGS OPT_FAST=-O2 \
	  -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" -LDFLAGS -lcrypto \
	  $(TOP_SOURCES) $(TOP_MODEL) -o Vprimrose_pka
endef

.PHONY: trace-compare

trace-compare:
	@test -n "$(TRACE_BASE)" || { echo "FAIL trace-compare: TRACE_BASE is not set"; exit 1; }
	@test -n "$(TRACE_BASE_SHA)" || { echo "FAIL trace-compare: $(TRACE_BASE) is not a commit"; exit 1; }
	@test -f $(TRACE_WORK)/rtl/primrose_pka.f || { echo "FAIL trace-compare: no RTL in $(TRACE_WORK)"; exit 1; }
	test -d $(TRACE_BASE_DIR)/rtl || { rm -rf $(TRACE_BASE_DIR)/part && mkdir -p $(TRACE_BASE_DIR)/part && \
	  git -C $(ROOT) archive $(TRACE_BASE_SHA) rtl | tar -x -C $(TRACE_BASE_DIR)/part && \
	  mv $(TRACE_BASE_DIR)/part/rtl $(TRACE_BASE_DIR)/rtl && rmdir $(TRACE_BASE_DIR)/part; }
	$(call trace_build,$(TRACE_BASE_DIR),$(TRACE_BASE_DIR))
	$(call trace_build,$(abspath $(TRACE_WORK)),$(TRACE_WORK_DIR))
	TRACE_PARALLEL=$(TRACE_PARALLEL) TRACE_BASE_LABEL=$(word 1,$(TRACE_LABELS)) \
	  TRACE_WORK_LABEL=$(word 2,$(TRACE_LABELS)) \
	  $(TOP_DIR)/trace_compare.sh $(TRACE_SEED) "$(TRACE_RUNARGS)" $(TRACE_BASE_DIR) $(TRACE_WORK_DIR) \
	  $(TRACE_TESTS)
