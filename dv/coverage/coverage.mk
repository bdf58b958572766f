# =============================================================================
# coverage.mk : merged RTL line, branch and cover point coverage
# =============================================================================

COV_DIR     := $(BUILD_DIR)/cov
COV_JOBS    ?= 2
COV_VFLAGS  := --coverage-line --coverage-user
COV_LISTS   := dv/tests/top_tests.txt dv/tests/sys_tests.txt dv/tests/cfg_tests.txt dv/tests/cov_tests.txt
COV_TIMEOUT ?= $(TB_TIMEOUT)
COV_REPORT  := python3 dv/coverage/cov_report.py

# Top-level runs named build__test__seed
COV_TOP_RUNS  := $(shell awk '$$1 ~ /^[a-z]/ && NF >= 3 {print $$1 "__" $$2 "__" $$3}' $(COV_LISTS))
COV_TB_BUILDS := $(sort $(foreach run,$(COV_TOP_RUNS),$(firstword $(subst __, ,$(run)))))

# First build of each unit bench. The other builds of a bench add no RTL
# coverage and would double the time of the target.
COV_UNIT_RUNS  = unit-axi_port-dq$(firstword $(AXI_PORT_BUILDS)) \
                 unit-csr-$(firstword $(CSR_BUILDS)) \
                 unit-datapath-$(firstword $(DATAPATH_BUILDS)) \
                 unit-dfi \
                 unit-map_arb \
                 unit-sched-$(firstword $(SCHED_BUILDS)) \
                 unit-timing-$(lastword $(TIMING_UNIT_BUILDS))

.PHONY: coverage cov-builds cov-units cov-top cov-report

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

# Builds and unit benches go one at a time, whatever -j the caller gave,
# because each Verilator build already uses two jobs. Only the top-level runs
# go in parallel.
coverage:
	@rm -rf $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs
	@$(MAKE) --no-print-directory -j 1 cov-builds
	@$(MAKE) --no-print-directory -j 1 cov-units
	@$(MAKE) --no-print-directory -j $(COV_JOBS) cov-top
	@$(MAKE) --no-print-directory cov-report

# -----------------------------------------------------------------------------
# Top-level testbench with coverage, one binary per build
# -----------------------------------------------------------------------------

cov-builds: $(addprefix cov-build-,$(COV_TB_BUILDS))

# Verilator is always called, because a source edited while an earlier build
# ran leaves a binary that is newer than the edit. Verilator compares its own
# record of the sources and returns at once when none changed. A failed build
# removes its binary, so every run of that build fails.
cov-build-%:
	@if $(MAKE) --no-print-directory -s -B BUILD_DIR=$(COV_DIR) \
	      TB_VFLAGS='$(TB_VFLAGS) $(COV_VFLAGS)' tb-build-$*; then \
	   echo "PASS  build $*"; \
	 else \
	   rm -f $(COV_DIR)/tb_$*/Vtb_top; echo "FAIL  build $*" | tee $(COV_DIR)/runs/build_$*.fail; \
	 fi

# -----------------------------------------------------------------------------
# Top-level runs
# -----------------------------------------------------------------------------

cov-top: $(addprefix $(COV_DIR)/runs/,$(addsuffix .top,$(COV_TOP_RUNS)))

# Only a passing run keeps its data file
$(COV_DIR)/runs/%.top:
	@set -- $(subst __, ,$*); \
	 log=$(COV_DIR)/logs/$*.log; data=$(COV_DIR)/data/top__$*.dat; \
	 if [ -x $(COV_DIR)/tb_$$1/Vtb_top ] && \
	    timeout $(COV_TIMEOUT) $(COV_DIR)/tb_$$1/Vtb_top +test=$$2 +seed=$$3 +build=$$1 \
	      +verilator+seed+$$3 +verilator+rand+reset+2 +verilator+error+limit+100 \
	      +verilator+coverage+file+$$data > $$log 2>&1 && \
	    grep -q "^RESULT PASS" $$log && [ -f $$data ]; then \
	   echo "PASS  top $$1 $$2 $$3" | tee $@; \
	 else \
	   rm -f $$data; echo "FAIL  top $$1 $$2 $$3 log $$log" | tee $@; \
	 fi

# -----------------------------------------------------------------------------
# Unit benches
# -----------------------------------------------------------------------------

cov-units:
	@for run in $(COV_UNIT_RUNS); do $(MAKE) --no-print-directory cov-unit-$$run; done

# Each bench runs through its own make target in a folder of its own, where
# links to the top of the tree stand in for it. The bench writes coverage.dat
# into the working folder, so sharing one folder would overwrite it.
COV_TREE = $(filter-out build,$(notdir $(wildcard $(PDC_ROOT)/*)))

cov-unit-%:
	@dir=$(COV_DIR)/unit/$*; mkdir -p $$dir; \
	 for tree in $(COV_TREE); do ln -sfn $(PDC_ROOT)/$$tree $$dir/$$tree; done; \
	 rm -f $$dir/coverage.dat; \
	 if $(MAKE) --no-print-directory -C $$dir -f $(PDC_ROOT)/Makefile PDC_ROOT=$(PDC_ROOT) \
	      BUILD_DIR=$$dir VERILATOR='$(VERILATOR) $(COV_VFLAGS)' $* > $$dir/make.log 2>&1 && \
	    [ -f $$dir/coverage.dat ]; then \
	   mv $$dir/coverage.dat $(COV_DIR)/data/unit__$*.dat; echo "PASS  unit $*" | tee $(COV_DIR)/runs/$*.unit; \
	 else \
	   echo "FAIL  unit $* log $$dir/make.log" | tee $(COV_DIR)/runs/$*.unit; \
	 fi

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

cov-report:
	@verilator_coverage --write $(COV_DIR)/merged.dat $(wildcard $(COV_DIR)/data/*.dat) \
	  > $(COV_DIR)/logs/merge.log 2>&1 || { cat $(COV_DIR)/logs/merge.log; exit 1; }
	@rm -rf $(COV_DIR)/annotate
	@verilator_coverage --annotate $(COV_DIR)/annotate --annotate-points \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/logs/annotate.log 2>&1 || { cat $(COV_DIR)/logs/annotate.log; exit 1; }
	@$(COV_REPORT) --data $(COV_DIR)/merged.dat --runs $(COV_DIR)/runs \
	  --exclude dv/coverage/exclusions.txt --points dv/coverage/cover_points.txt --missed
