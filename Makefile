# =============================================================================
# Makefile : lint, test, elab, coverage, model, mutants, synth
# =============================================================================

export PDC_ROOT := $(CURDIR)
BUILD_DIR       ?= $(PDC_ROOT)/build
JOBS            ?= $(shell nproc)

# Shipped builds: name and parameter overrides
BUILDS          := default dq32_x8_r2 dq16_r2_p1 dq16_x8_d24 dq16_id1_b4
PARAMS_default     := -f rtl/builds/default.f
PARAMS_dq32_x8_r2  := -f rtl/builds/dq32_x8_r2.f
PARAMS_dq16_r2_p1  := -f rtl/builds/dq16_r2_p1.f
PARAMS_dq16_x8_d24 := -f rtl/builds/dq16_x8_d24.f
PARAMS_dq16_id1_b4 := -f rtl/builds/dq16_id1_b4.f

VERILATOR       ?= verilator
SLANG           ?= slang
YOSYS           ?= yosys

# Verilator's C++ goes through ccache where it is installed, so the runtime
# library is compiled once and a mutant reuses every file that its fault
# leaves unchanged. The cache sits in the build folder because CI runs with
# an empty HOME.
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(BUILD_DIR)/ccache
endif

.PHONY: all ci lint test elab formal model mutants coverage synth pnr gate format clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------

# slang waivers:
#   unused-but-set-variable  the unused_* sinks collect deliberately unused bits
#   empty-output-connection  shared submodule outputs a unit does not need
#   case-enum-explicit       case statements whose default arm covers the rest
#   unused-port              inputs kept for a uniform unit interface, also
#                            waived with their reasons in rtl/lint.vlt
SLANG_WAIVERS := -Wno-unused-but-set-variable -Wno-empty-output-connection \
                 -Wno-case-enum-explicit -Wno-unused-port

# Verilator waivers that only one build's parameters call for sit beside its
# file list, as rtl/builds/<build>.vlt
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -f rtl/pdc.f rtl/lint.vlt $(wildcard rtl/builds/$*.vlt) \
	  --top-module pdc_top $(PARAMS_$*)
	$(SLANG) -f rtl/pdc.f --top pdc_top -Weverything $(SLANG_WAIVERS) --error-limit 0 \
	  -Werror $(PARAMS_$*) -q

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design and checks structure
# -----------------------------------------------------------------------------

# Yosys and its slang front end crash now and then when they run threads on a
# loaded machine (a segfault in about one run of thirty, with twelve runs side
# by side), so elaboration and the proofs run them on one thread
elab-% formal-sched formal-sched-service formal-sched-narrow formal-timing: export YOSYS_MAX_THREADS := 1

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	PDC_PARAMS="$(PARAMS_$*)" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Tests: unit benches and the top-level testbench
# -----------------------------------------------------------------------------

# C++ optimization of the unit benches, added to their Verilator command
# lines. Benches whose runs take seconds build unoptimized, which halves the
# build. The scheduler bench runs for half a minute, and -O1 builds it a
# fifth faster than the default -Os at the same run time.
UNIT_CXX_UNOPTIMIZED := -MAKEFLAGS OPT_FAST=-O0
UNIT_CXX_LIGHT       := -MAKEFLAGS OPT_FAST=-O1

UNIT_TARGETS :=
-include $(wildcard dv/unit/*/unit.mk)
-include dv/dv.mk
-include dv/coverage/coverage.mk

test: $(UNIT_TARGETS) $(TOP_TEST_TARGETS)

# -----------------------------------------------------------------------------
# Formal proofs, Murphi models and mutants
# -----------------------------------------------------------------------------

# sby runs on job slots of its own, because its time limit counts from the
# start of a task, also while the task waits for a shared slot
SBY ?= env -u MAKEFLAGS sby

FORMAL_TARGETS :=
-include $(wildcard dv/formal/*/*.mk)
-include dv/model/model.mk

formal: $(FORMAL_TARGETS)

# One target per test, so the tests share the job slots of the caller, and
# the verdicts are tallied once all have run. The mutants of a test run one
# after another in one copy, so all but the first reuse its C++ from ccache.
# Tests whose benches build longest start first.
MUTANT_LONG_TESTS := unit-sched-default unit-map_arb unit-timing-x8_r2 unit-csr-p2_d16 \
                     unit-csr-default unit-axi_port-dq64 unit-axi_port-dq16 unit-datapath-default
MUTANT_ORDER       = awk -F'\t' -v long="$(MUTANT_LONG_TESTS)" \
                       'BEGIN { count = split(long, names, " "); for (i = 1; i <= count; i++) rank[names[i]] = i } \
                        $$1 ~ /^M[0-9]/ { print ($$8 in rank ? rank[$$8] : count + 1), NR, $$1, $$8 }' \
                       dv/mutants/mutants.tsv | sort -k1,1n -k2,2n
MUTANT_IDS         = $(shell $(MUTANT_ORDER) | cut -d" " -f3)
MUTANT_TESTS       = $(shell $(MUTANT_ORDER) | awk '!seen[$$4]++ { print $$4 }')
MUTANT_JOBS       ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
MUTANT_PARALLEL    = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(MUTANT_JOBS))

mutants:
	@rm -rf $(BUILD_DIR)/mutants
	@$(MAKE) --no-print-directory -k $(MUTANT_PARALLEL) $(addprefix mutant-test-,$(MUTANT_TESTS)); \
	 runs=$$?; dv/mutants/run.sh --report $(MUTANT_IDS) && test $$runs -eq 0

mutant-test-%:
	@dv/mutants/run.sh --run $$(awk -F'\t' -v test=$* '$$1 ~ /^M[0-9]/ && $$8 == test { print $$1 }' \
	   dv/mutants/mutants.tsv)

mutant-%:
	@dv/mutants/run.sh --run $*

# -----------------------------------------------------------------------------
# Synthesis and layout: OpenROAD flow on ASAP7
# -----------------------------------------------------------------------------

include syn/synth.mk
include dv/gate/gate.mk

format:
	verible-verilog-format --flagfile=.verible-format --inplace $(shell find rtl dv -name '*.sv')

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# CI: every per-landing check, one closing line
# -----------------------------------------------------------------------------

# The coverage step runs every unit bench and top-level test of make test on
# instrumented builds with the same pass rules, so test is not run again.
# The steps run side by side under one make, so they share its JOBS slots,
# and coverage, the longest, starts first.
CI_STEPS ?= coverage formal mutants lint elab

ci:
	@rm -rf $(BUILD_DIR)/ci
	@mkdir -p $(BUILD_DIR)/ci
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix ci-step-,$(CI_STEPS)); \
	 pass=0; fail=0; \
	 for step in $(CI_STEPS); do \
	   echo "==== $$step"; cat $(BUILD_DIR)/ci/$$step.log; \
	   if [ "$$(cat $(BUILD_DIR)/ci/$$step.status)" = 0 ]; then pass=$$((pass + 1)); \
	   else fail=$$((fail + 1)); echo "ci: step $$step failed"; fi; \
	 done; \
	 echo "ci: $$pass passed, $$fail failed"; \
	 test $$fail -eq 0

# A step that fails leaves the others running, and its status is kept
ci-step-%:
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory $* > $(BUILD_DIR)/ci/$*.log 2>&1; \
	 echo $$? > $(BUILD_DIR)/ci/$*.status; \
	 echo "ci: step $* took $$(( $$(date +%s) - start )) s" >> $(BUILD_DIR)/ci/$*.log
