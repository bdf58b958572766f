# =============================================================================
# coverage.mk : tests on instrumented builds, merged coverage and cover points
# =============================================================================

COV_DIR     := $(BUILD_DIR)/cov
COV_JOBS    ?= 2
COV_VFLAGS  := --coverage-line --coverage-user
COV_TIMEOUT ?= $(TB_TIMEOUT)
COV_REPORT  := python3 dv/coverage/cov_report.py

# Under make ci the steps share its job slots, so no count of their own
COV_PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(COV_JOBS))

# Tests that run longest, longest first
COV_LONG_TESTS := be_wait be_wait_order target3 rand_config target2_rmw target2 \
                  write_hold_stream rand_all_ports

# Every top-level run as build__test__seed, the long tests first and the rest in
# list order
COV_RUNS := $(shell awk -v long="$(COV_LONG_TESTS)" \
              'BEGIN { count = split(long, names); for (i = 1; i <= count; i++) rank[names[i]] = i } \
               $$1 ~ /^[a-z]/ && NF >= 3 { print ($$2 in rank ? rank[$$2] : count + 1), NR, \
               $$1 "__" $$2 "__" $$3 }' $(TOP_LISTS) | sort -k1,1n -k2,2n | cut -d" " -f3)

# Every build that a test list names
COV_TB_BUILDS := $(sort $(foreach run,$(COV_RUNS),$(firstword $(subst __, ,$(run)))))

# Every build of every unit bench, so these runs are the unit tests as well.
# The benches that build longest come first.
COV_UNIT_RUNS = unit-map_arb \
                $(addprefix unit-models-,$(MODELS_BUILDS)) \
                $(addprefix unit-sched-,$(SCHED_BUILDS)) \
                $(addprefix unit-axi_port-dq,$(AXI_PORT_BUILDS)) \
                $(addprefix unit-csr-,$(CSR_BUILDS)) \
                $(addprefix unit-timing-,$(TIMING_UNIT_BUILDS)) \
                $(addprefix unit-datapath-,$(DATAPATH_BUILDS)) \
                unit-dfi

COV_UNIT_BENCHES := unit-axi_port unit-csr unit-datapath unit-dfi unit-map_arb unit-models \
                    unit-sched unit-timing

.PHONY: coverage cov-all cov-builds cov-units cov-top cov-results cov-report

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

# The top-level runs here keep the pass rules of make test: assertions on,
# random initial state, the same seeds and the known failures. Builds, unit
# benches and top-level runs share the job slots, and a run starts as soon as
# its build is made. The results and the report run even when a test failed.
coverage:
	@missing="$(filter-out $(COV_UNIT_BENCHES),$(UNIT_TARGETS))"; \
	 if [ -n "$$missing" ]; then echo "coverage: no coverage runs for $$missing"; exit 1; fi
	@rm -rf $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs $(COV_DIR)/lists
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/runs $(COV_DIR)/logs $(COV_DIR)/lists
	@$(MAKE) --no-print-directory -k $(COV_PARALLEL) cov-all; all=$$?; \
	 $(MAKE) --no-print-directory cov-results; results=$$?; \
	 $(MAKE) --no-print-directory cov-report; report=$$?; \
	 test $$all -eq 0 && test $$results -eq 0 && test $$report -eq 0

# The runs of a build are listed ahead of the unit benches, so they take the
# free job slots as soon as their build is made and the longest run starts
# early instead of ending the step.
cov-all: cov-builds cov-top cov-units

# -----------------------------------------------------------------------------
# Top-level testbench with coverage, one binary per build
# -----------------------------------------------------------------------------

cov-builds: $(addprefix cov-build-,$(COV_TB_BUILDS))

# The build decides from the source hash kept beside its binary. A failed
# build removes its binary, so every run of that build fails.
cov-build-%:
	@if $(MAKE) --no-print-directory -s BUILD_DIR=$(COV_DIR) \
	      TB_VFLAGS='$(TB_VFLAGS) $(COV_VFLAGS)' tb-build-$*; then \
	   echo "PASS  build $*"; \
	 else \
	   rm -f $(COV_DIR)/tb_$*/Vtb_top; echo "FAIL  build $*" | tee $(COV_DIR)/runs/build_$*.fail; \
	 fi

# -----------------------------------------------------------------------------
# Top-level runs, one target each after the build it names
# -----------------------------------------------------------------------------

cov-top: $(addprefix cov-run-,$(COV_RUNS))

$(foreach run,$(COV_RUNS),$(eval cov-run-$(run): cov-build-$(firstword $(subst __, ,$(run)))))

# The record that run_top.sh leaves in runs/ is the result, and a missing
# record fails in cov-results
cov-run-%:
	@echo "$(subst __, ,$*)" > $(COV_DIR)/lists/$*.txt
	@BUILD_DIR=$(COV_DIR) TB_PREBUILT=1 TB_TIMEOUT=$(COV_TIMEOUT) TOP_JOBS=1 \
	  COV_DATA=$(COV_DIR)/data RUN_DIR=$(COV_DIR)/runs \
	  bash dv/tests/run_top.sh $(TB_KNOWN_LIST) $(COV_DIR)/lists/$*.txt \
	  > $(COV_DIR)/lists/$*.out 2>&1 || true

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
# Results in list order
# -----------------------------------------------------------------------------

# Every run must have left its record, so a crash of the runner or a run that
# never started fails here
cov-results:
	@passed=0; failed=0; missing=0; \
	 for run in $(COV_RUNS); do \
	   if [ -s $(COV_DIR)/lists/$$run.out ] && [ -s $(COV_DIR)/runs/$$run.top ]; then \
	     grep -v '^top: ' $(COV_DIR)/lists/$$run.out; \
	     case $$(cut -d' ' -f1 $(COV_DIR)/runs/$$run.top) in \
	       PASS) passed=$$((passed + 1)) ;; \
	       KNOWN) ;; \
	       *) failed=$$((failed + 1)) ;; \
	     esac; \
	   else \
	     echo "FAIL  $$(echo $$run | sed 's/__/ /g') no result"; failed=$$((failed + 1)); \
	   fi; \
	 done; \
	 for unit in $(COV_UNIT_RUNS); do \
	   [ -s $(COV_DIR)/runs/$$unit.unit ] || { echo "FAIL  unit $$unit no result"; missing=1; }; \
	 done; \
	 echo "top: $$passed passed, $$failed failed"; \
	 test $$failed -eq 0 && test $$missing -eq 0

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