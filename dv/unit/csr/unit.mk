# =============================================================================
# unit.mk : register block unit bench
# =============================================================================

UNIT_TARGETS += unit-csr

CSR_BUILDS         := default p2_d16 p1_d8
CSR_PARAMS_default :=
CSR_PARAMS_p2_d16  := -GPORTS=2 -GQUEUE_DEPTH=16
CSR_PARAMS_p1_d8   := -GPORTS=1 -GQUEUE_DEPTH=8 -GDQ_WIDTH=16

.PHONY: unit-csr
unit-csr: $(addprefix unit-csr-,$(CSR_BUILDS))

unit-csr-%:
	@mkdir -p $(BUILD_DIR)/unit/csr/$*
	$(VERILATOR) --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal \
	  +define+PDC_ASSERT_ON -f dv/unit/csr/tb.f --top-module tb_pdc_csr $(CSR_PARAMS_$*) \
	  -CFLAGS -I$(PDC_ROOT)/sw -Mdir $(BUILD_DIR)/unit/csr/$* -o Vtb_pdc_csr \
	  > $(BUILD_DIR)/unit/csr/$*/build.log 2>&1 || (cat $(BUILD_DIR)/unit/csr/$*/build.log; exit 1)
	$(BUILD_DIR)/unit/csr/$*/Vtb_pdc_csr +verilator+seed+1
