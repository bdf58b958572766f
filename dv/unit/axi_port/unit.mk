# =============================================================================
# unit.mk : pdc_axi_port unit testbench
# =============================================================================

AXI_PORT_DIR    := $(BUILD_DIR)/axi_port
AXI_PORT_BUILDS := 64 32 16

.PHONY: unit-axi_port
UNIT_TARGETS += unit-axi_port

unit-axi_port: $(addprefix unit-axi_port-dq,$(AXI_PORT_BUILDS))

unit-axi_port-dq%:
	@mkdir -p $(AXI_PORT_DIR)/dq$*
	$(VERILATOR) --binary --timing --assert +define+PDC_ASSERT_ON -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/unit/axi_port/tb.f --top-module tb_pdc_axi_port -GDQ_WIDTH=$* \
	  -Mdir $(AXI_PORT_DIR)/dq$* -o tb_pdc_axi_port -j 2 -O2 $(UNIT_CXX_UNOPTIMIZED) \
	  >$(AXI_PORT_DIR)/dq$*/build.log 2>&1 \
	  || (tail -40 $(AXI_PORT_DIR)/dq$*/build.log; exit 1)
	$(AXI_PORT_DIR)/dq$*/tb_pdc_axi_port +verilator+seed+1 | tee $(AXI_PORT_DIR)/dq$*/run.log
	@grep -q "axi_port: [0-9]* passed, 0 failed" $(AXI_PORT_DIR)/dq$*/run.log
