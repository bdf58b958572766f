# =============================================================================
# unit.mk : pdc_dfi and pdc_maint unit bench
# =============================================================================

DFI_UNIT_DIR   := $(BUILD_DIR)/unit/dfi
DFI_UNIT_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps +define+PDC_ASSERT_ON \
                  -Wno-fatal -Wno-lint -Wno-style --top-module tb_pdc_dfi_maint \
                  $(UNIT_CXX_UNOPTIMIZED)

.PHONY: unit-dfi
UNIT_TARGETS += unit-dfi

unit-dfi:
	@mkdir -p $(DFI_UNIT_DIR)
	$(VERILATOR) $(DFI_UNIT_FLAGS) -f dv/unit/dfi/tb.f -Mdir $(DFI_UNIT_DIR)/obj \
	  -o tb_pdc_dfi_maint > $(DFI_UNIT_DIR)/build.log 2>&1 || (tail -40 $(DFI_UNIT_DIR)/build.log; exit 1)
	$(DFI_UNIT_DIR)/obj/tb_pdc_dfi_maint +verilator+seed+1 > $(DFI_UNIT_DIR)/run.log 2>&1; status=$$?; \
	  grep -E "^test:|FAIL|dfi:|Assertion|Error|failed" $(DFI_UNIT_DIR)/run.log | head -80; \
	  test $$status -eq 0 && grep -q "dfi: [0-9]* passed, 0 failed" $(DFI_UNIT_DIR)/run.log
