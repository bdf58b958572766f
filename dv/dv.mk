# =============================================================================
# dv.mk : top-level testbench builds and test runs
# =============================================================================

TB_DIR        := dv/tb
TB_TEST_LIST  ?= dv/tests/top_tests.txt
TB_KNOWN_LIST := dv/tests/known_failing.txt
TB_JOBS       ?= 2

# Wall-clock limit of one run. The longest, be_wait, takes about 200 s alone
# and may share two cores with four other processes in CI, so the limit is
# set well above that. The testbench watchdog ends a run that stalls.
TB_TIMEOUT    ?= 1800

TB_SOURCES := $(TB_DIR)/pdc_dram_cfg_pkg.sv \
              $(TB_DIR)/pdc_ddr4_pkg.sv \
              $(TB_DIR)/pdc_dfi_checker.sv \
              $(TB_DIR)/pdc_phy_model.sv \
              $(TB_DIR)/pdc_tb_pkg.sv \
              $(TB_DIR)/pdc_tb_sys_if.sv \
              $(TB_DIR)/pdc_tb_apb_if.sv \
              $(TB_DIR)/pdc_tb_axi_if.sv \
              $(TB_DIR)/pdc_tb_env.sv \
              $(TB_DIR)/pdc_tb_tests.sv \
              $(TB_DIR)/pdc_tb_tests_sys.sv \
              $(TB_DIR)/pdc_tb_tests_cfg.sv \
              $(TB_DIR)/pdc_tb_tests_cov.sv \
              $(TB_DIR)/pdc_tb_tests_spec.sv \
              $(TB_DIR)/pdc_tb_sys_probe.sv \
              $(TB_DIR)/tb_top.sv
TB_C_SOURCES := $(TB_DIR)/pdc_sw.c
TB_RTL_DEPS  := $(wildcard rtl/*.sv rtl/*.svh rtl/lib/*.sv) rtl/pdc.f sw/pdc_regs.h

# Random initial state, assertions on, no -march=native. Only the code that
# runs every cycle gets -O1, and Verilator builds its slow code (constructors,
# initial blocks, static tables) unoptimized. At -O1 one such file of the
# default build took 104 s of gcc, against 9 s unoptimized.
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) \
             --x-initial unique --x-assign unique \
             +define+PDC_ASSERT_ON \
             -Wno-fatal -Wno-lint -Wno-style \
             --top-module tb_top --timescale 1ns/1ps \
             -CFLAGS "-I$(PDC_ROOT)/sw" -MAKEFLAGS "OPT_FAST=-O1"

# -----------------------------------------------------------------------------
# One binary per build
# -----------------------------------------------------------------------------

# A binary is rebuilt whenever the hash of its flags, source names and
# contents differs from the one kept beside it. The hash is taken before and
# after Verilator runs and kept only when both agree, so a source edited
# during a build is caught by the next one. The C object is removed before a
# rebuild, because the make that Verilator calls keeps it by timestamp.
TB_HASHED  = $(sort $(TB_SOURCES) $(TB_C_SOURCES) $(TB_RTL_DEPS) $(filter %.f,$(PARAMS_$*)))
TB_HASH    = { echo '$(TB_VFLAGS) $(PARAMS_$*)'; sha1sum $(TB_HASHED); } | sha1sum
TB_OBJECTS = $(notdir $(TB_C_SOURCES:.c=.o))

tb-build-%:
	@dir=$(BUILD_DIR)/tb_$*; mkdir -p $$dir; \
	 before=$$($(TB_HASH)); \
	 if [ -x $$dir/Vtb_top ] && [ "$$before" = "$$(cat $$dir/sources.sha1 2>/dev/null)" ]; then exit 0; fi; \
	 rm -f $$dir/sources.sha1 $(addprefix $$dir/,$(TB_OBJECTS)); \
	 echo "verilator: tb_top of build $*"; \
	 $(VERILATOR) $(TB_VFLAGS) -Mdir $$dir $(PARAMS_$*) -f rtl/pdc.f $(TB_SOURCES) $(TB_C_SOURCES) \
	   > $$dir/build.log 2>&1 || { tail -n 40 $$dir/build.log; rm -f $$dir/Vtb_top; exit 1; }; \
	 after=$$($(TB_HASH)); \
	 if [ "$$before" = "$$after" ]; then echo "$$before" > $$dir/sources.sha1; fi

# -----------------------------------------------------------------------------
# Test lists: build, test and seed per line
# -----------------------------------------------------------------------------

TOP_LISTS := dv/tests/top_tests.txt dv/tests/sys_tests.txt dv/tests/cfg_tests.txt \
             dv/tests/cov_tests.txt
TOP_JOBS  ?= 1
TOP_RUN    = BUILD_DIR=$(BUILD_DIR) MAKE="$(MAKE)" TB_TIMEOUT=$(TB_TIMEOUT) TOP_JOBS=$(TOP_JOBS) \
             bash dv/tests/run_top.sh

.PHONY: test-top test-sys test-cfg test-cov
TOP_TEST_TARGETS += test-top test-sys test-cfg test-cov

test-top: $(addprefix tb-build-,$(BUILDS))
	@$(TOP_RUN) $(TB_KNOWN_LIST) $(TB_TEST_LIST)

test-sys: $(addprefix tb-build-,$(BUILDS))
	@$(TOP_RUN) $(TB_KNOWN_LIST) dv/tests/sys_tests.txt

test-cfg: $(addprefix tb-build-,$(BUILDS))
	@$(TOP_RUN) $(TB_KNOWN_LIST) dv/tests/cfg_tests.txt

test-cov: $(addprefix tb-build-,$(BUILDS))
	@$(TOP_RUN) $(TB_KNOWN_LIST) dv/tests/cov_tests.txt

# One run named build__test__seed, without the known failures, as the test of
# a mutant
top-run-%:
	@mkdir -p $(BUILD_DIR)
	@echo "$(subst __, ,$*)" > $(BUILD_DIR)/top-run-$*.txt
	@$(TOP_RUN) /dev/null $(BUILD_DIR)/top-run-$*.txt
