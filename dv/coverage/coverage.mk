# =============================================================================
# coverage.mk : tests on instrumented builds, merged coverage and cover points
# =============================================================================

COV_DIR     := $(BUILD_DIR)/cov
COV_JOBS    ?= 2
COV_VFLAGS  := --coverage-line --coverage-user
COV_TIMEOUT ?= $(TB_TIMEOUT)
COV_REPORT  := python3 dv/coverage/cov_report.py

# Every build that a test list names
COV_TB_BUILDS := $(sort $(shell awk '$$1 ~ /^[a-z]/ && NF >= 3 {print $$1}' $(TOP_LISTS)))

# Every build of every unit bench, so these runs are the unit tests as well
COV_UNIT_RUNS = $(addprefix unit-axi_port-dq,$(AXI_PORT_BUILDS)) \
                $(addprefix unit-csr-,$(CSR_BUILDS)) \
                $(addprefix unit-datapath-,$(DATAPATH_BUILDS)) \
                unit-dfi \
                unit-map_arb \
                $(addprefix unit-models-,$(MODELS_BUILDS)) \
                $(addprefix unit-sched-,$(SCHED_BUILDS)) \
                $(addprefix unit-timing-,$(TIMING_UNIT_BUILDS))

COV_UNIT_BENCHES := unit-axi_port unit-csr unit-datapath unit-dfi unit-map_arb unit-models \
                    unit-sched unit-timing

.PHONY: coverage cov-builds cov-units cov-top cov-report

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

# The top-level runs here keep the pass rules of make test: assertions on,
# random initial state, the same seeds and the known failures. The report
# runs even when a test failed, and either failure fails the target.
coverage:
	@missing="$(filter-out $(COV_UNIT_BENCHES),$(UNIT_TARGETS))"; \
	 if [ -n "$$missing" ]; then echo "coverage: no coverage runs for $$missing"; exit 1; fi
	@rm -rf $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs
	@$(MAKE) --no-print-directory -j $(COV_JOBS) cov-builds cov-units; \
	 $(MAKE) --no-print-directory cov-top; top=$$?; \
	 $(MAKE) --no-print-directory cov-report; report=$$?; \
	 test $$top -eq 0 && test $$report -eq 0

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

cov-top:
	@BUILD_DIR=$(COV_DIR) TB_PREBUILT=1 TB_TIMEOUT=$(COV_TIMEOUT) TOP_JOBS=$(COV_JOBS) \
	  COV_DATA=$(COV_DIR)/data RUN_DIR=$(COV_DIR)/runs \
	  bash dv/tests/run_top.sh $(TB_KNOWN_LIST) $(TOP_LISTS)

# -----------------------------------------------------------------------------
# Unit benches
# -----------------------------------------------------------------------------

cov-units: $(addprefix cov-unit-,$(COV_UNIT_RUNS))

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
	    [ -s $$dir/coverage.dat ]; then \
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
