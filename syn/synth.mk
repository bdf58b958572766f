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
PNR_NETLIST  = $(BUILD_DIR)/pnr/pdc_top/results/$(FLOW_SUBDIR)/1_2_yosys.v

# The units of the layout build, smallest first, each under 40,000 cells.
# pdc_axi_port is laid out as its read and write halves, which hold all but
# its glue.
PNR_UNITS ?= pdc_map_arb pdc_maint pdc_csr pdc_dfi pdc_datapath pdc_timing \
             pdc_axi_port_rd pdc_axi_port_wr pdc_sched

SYNTH_REPORTS ?= $(SYNTH_DIR)/reports/$(FLOW_SUBDIR)

# Library lists as the flow resolves them
flow_libs = $$($(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/flow print-$(1) | sed -n 's/^$(1): //p')

LIB_ENV = WC_LIB_FILES="$(call flow_libs,WC_LIB_FILES)" \
          BC_LIB_FILES="$(call flow_libs,BC_LIB_FILES)"

REPORT_CMD = $(LIB_ENV) $(PDC_ROOT)/syn/report.sh $(SYNTH_DIR)/results/$(FLOW_SUBDIR) \
             $(SYNTH_REPORTS)

.PHONY: synth synth-report pnr pnr-unit pnr-synth pnr-report depth

# =============================================================================
# Synthesis and timing of the default build at both corners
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

# The layout build is also far past 40,000 cells, so make pnr lays out its
# units one after another. PNR_UNITS=pdc_top lays it out whole. Parameters
# that a unit does not have are ignored.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	exit $$status

pnr-unit:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) > $(PNR_DIR)/pnr.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/pnr.log; echo "make pnr: $(PNR_UNIT) failed in the flow"; exit 1; }
	$(LIB_ENV) $(PDC_ROOT)/syn/layout_report.sh $(PNR_DIR) $(FLOW_SUBDIR)

pnr-report:
	$(LIB_ENV) $(PDC_ROOT)/syn/layout_report.sh $(PNR_DIR) $(FLOW_SUBDIR)

# Synthesis only, for the cell count and the gate-level test
pnr-synth:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) synth > $(PNR_DIR)/synth.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/synth.log; exit 1; }
	@grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$$" $(PNR_DIR)/reports/$(FLOW_SUBDIR)/synth_stat.txt | tail -n 1
	@grep "Chip area for top module" $(PNR_DIR)/reports/$(FLOW_SUBDIR)/synth_stat.txt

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
