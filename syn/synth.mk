# =============================================================================
# synth.mk : synthesis and layout through the OpenROAD flow
# =============================================================================

PDC_ROOT        ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD_DIR       ?= $(PDC_ROOT)/build
FLOW_HOME       ?= /opt/orfs/flow
FLOW_CORES      ?= 2
SYNTH_DIR       ?= $(BUILD_DIR)/synth
PNR_BUILD       ?= layout
PNR_UNIT        ?= pdc_top
PNR_DIR         ?= $(BUILD_DIR)/pnr/$(PNR_UNIT)
PNR_CORES       ?= 3

# Top parameters of the layout build as name and value pairs
PNR_PARAMS      := $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' \
                     $(PDC_ROOT)/rtl/builds/$(PNR_BUILD).f)

export PDC_ROOT

# Yosys abc hangs on long temporary paths.
FLOW_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
            DESIGN_CONFIG=$(PDC_ROOT)/syn/config.mk

SYNTH_FLOW = $(FLOW_MAKE) WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(FLOW_CORES)
PNR_FLOW   = $(FLOW_MAKE) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
             DESIGN_NAME=$(PNR_UNIT) VERILOG_TOP_PARAMS="$(PNR_PARAMS)"

FLOW_SUBDIR  = asap7/pdc/base
PNR_NETLIST  = $(PNR_DIR)/results/$(FLOW_SUBDIR)/1_2_yosys.v

# Library lists as the flow resolves them
flow_libs = $$($(SYNTH_FLOW) print-$(1) | sed -n 's/^$(1): //p')

REPORT_CMD = WC_LIB_FILES="$(call flow_libs,WC_LIB_FILES)" \
             BC_LIB_FILES="$(call flow_libs,BC_LIB_FILES)" \
             $(PDC_ROOT)/syn/report.sh $(SYNTH_DIR)/results/$(FLOW_SUBDIR) \
             $(SYNTH_DIR)/reports/$(FLOW_SUBDIR)

.PHONY: synth synth-report pnr pnr-synth pnr-report depth

# =============================================================================
# Synthesis and timing of the default build
# =============================================================================

synth:
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	$(REPORT_CMD)

synth-report:
	$(REPORT_CMD)

# =============================================================================
# Layout of the reduced build
# =============================================================================

# The default build is far past 40,000 cells, so layout runs rtl/builds/layout.f,
# whole or one unit at a time (PNR_UNIT). Parameters a unit lacks are ignored.
pnr-synth:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) synth > $(PNR_DIR)/synth.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/synth.log; exit 1; }
	@grep -A 1 "Chip area for top module" $(PNR_DIR)/reports/$(FLOW_SUBDIR)/synth_stat.txt || true
	@grep -m 1 -i "cells$$\|number of cells" $(PNR_DIR)/reports/$(FLOW_SUBDIR)/synth_stat.txt || true

pnr:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) > $(PNR_DIR)/pnr.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/pnr.log; exit 1; }
	$(PDC_ROOT)/syn/layout_report.sh $(PNR_DIR) $(FLOW_SUBDIR)

pnr-report:
	$(PDC_ROOT)/syn/layout_report.sh $(PNR_DIR) $(FLOW_SUBDIR)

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
