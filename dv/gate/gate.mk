# =============================================================================
# gate.mk : netlist test of the layout build in Icarus Verilog
# =============================================================================

GATE_DIR      ?= $(BUILD_DIR)/gate
GATE_NETLIST  ?= $(PNR_NETLIST)
GATE_CELLS    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TIMEOUT  ?= 3600
IVERILOG      ?= iverilog
VVP           ?= vvp

# Testbench parameters of the layout build
GATE_PARAMS   := $(shell sed -n 's/^-G\(DQ_WIDTH\|RANKS\|PORTS\)=/-Ptb_gate.\1=/p' \
                   $(PDC_ROOT)/rtl/builds/$(PNR_BUILD).f)

GATE_SOURCES   = dv/gate/tb_gate.sv dv/gate/pdc_fakeram7.v \
                 $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v

.PHONY: gate gate-tools FORCE

# Icarus comes with the machine image. Where it is missing, the Debian
# package is installed, as .ci/run does for its packages.
gate-tools:
	@command -v $(IVERILOG) > /dev/null || { apt-get update -q && \
	  DEBIAN_FRONTEND=noninteractive apt-get install -y -q iverilog; }
	@$(IVERILOG) -V 2>&1 | head -n 1

# The flow decides whether the layout build needs synthesis again.
$(PNR_NETLIST): FORCE
	$(MAKE) --no-print-directory pnr-synth PNR_UNIT=pdc_top

gate: gate-tools $(GATE_NETLIST)
	@test -s $(GATE_CELLS)/empty.v || { echo "gate: no ASAP7 cell models in $(GATE_CELLS)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/tb_gate.vvp -s tb_gate $(GATE_PARAMS) \
	  $(GATE_SOURCES) $(GATE_NETLIST) > $(GATE_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(GATE_DIR)/build.log; exit 1; }
	@timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_DIR)/tb_gate.vvp > $(GATE_DIR)/run.log 2>&1; \
	  status=$$?; grep -v "^VCD" $(GATE_DIR)/run.log | tail -n 12; \
	  test $$status -eq 0 && grep -q "^RESULT PASS" $(GATE_DIR)/run.log
