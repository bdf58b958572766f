# =============================================================================
# synth.mk : synthesis and layout through the OpenROAD flow
# =============================================================================

PDC_ROOT        ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD_DIR       ?= $(PDC_ROOT)/build
FLOW_HOME       ?= /opt/orfs/flow
SYNTH_DIR       ?= $(BUILD_DIR)/synth
FLOW_CORES      ?= 2
PNR_DIR         ?= $(SYNTH_DIR)/pnr
PNR_PARAMS      ?= DQ_WIDTH 16 QUEUE_DEPTH 8 PORTS 1

export PDC_ROOT

# Yosys abc hangs on long temporary paths.
FLOW_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
            DESIGN_CONFIG=$(PDC_ROOT)/syn/config.mk \
            NUM_CORES=$(FLOW_CORES)

FLOW_RESULTS = $(SYNTH_DIR)/results/asap7/pdc/base
FLOW_REPORTS = $(SYNTH_DIR)/reports/asap7/pdc/base

REPORT_CMD = WC_LIB_FILES="$$($(FLOW_MAKE) WORK_HOME=$(SYNTH_DIR) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
             $(PDC_ROOT)/syn/report.sh $(FLOW_RESULTS) $(FLOW_REPORTS)

.PHONY: synth synth-report pnr depth

# =============================================================================
# Synthesis and slow-corner timing
# =============================================================================

synth:
	@mkdir -p $(SYNTH_DIR)
	$(FLOW_MAKE) WORK_HOME=$(SYNTH_DIR) synth > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	$(REPORT_CMD)

synth-report:
	$(REPORT_CMD)

# =============================================================================
# Layout
# =============================================================================

# The default build is far past 40,000 cells, so layout runs a reduced one.
pnr:
	@mkdir -p $(PNR_DIR)
	$(FLOW_MAKE) WORK_HOME=$(PNR_DIR) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" > $(PNR_DIR)/pnr.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/pnr.log; exit 1; }

# =============================================================================
# Gate depth of one unit
# =============================================================================

# A quick depth check for pipelining work, not a timing sign-off. Two-input
# gates count more levels than ASAP7's compound cells, so about twenty of
# them fit the clock at the slow corner.
UNIT ?= pdc_sched

depth:
	@mkdir -p $(BUILD_DIR)/depth
	PDC_UNIT=$(UNIT) PDC_PARAMS="$(PARAMS)" PDC_DEPTH_REPORT=$(BUILD_DIR)/depth/$(UNIT).txt \
	  TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/depth/$(UNIT).log -c syn/depth.tcl > /dev/null
	@grep -m 1 "Longest topological path" $(BUILD_DIR)/depth/$(UNIT).txt
