# =============================================================================
# unit.mk : map_arb unit bench
# =============================================================================

MAP_ARB_DIR   := $(BUILD_DIR)/unit/map_arb
MAP_ARB_FLAGS := --binary --timing --assert -j 2 +define+PDC_ASSERT_ON \
                 -Wno-fatal -Wno-lint -Wno-style --top-module tb_pdc_map_arb \
                 $(UNIT_CXX_UNOPTIMIZED)

.PHONY: unit-map_arb
UNIT_TARGETS += unit-map_arb

unit-map_arb:
	@mkdir -p $(MAP_ARB_DIR)
	$(VERILATOR) $(MAP_ARB_FLAGS) -f dv/unit/map_arb/tb.f --Mdir $(MAP_ARB_DIR)/obj \
	  -o tb_pdc_map_arb > $(MAP_ARB_DIR)/build.log 2>&1 || (tail -40 $(MAP_ARB_DIR)/build.log; exit 1)
	$(MAP_ARB_DIR)/obj/tb_pdc_map_arb > $(MAP_ARB_DIR)/run.log 2>&1; status=$$?; \
	  grep -E "FAIL|map_arb:|Assertion|Error" $(MAP_ARB_DIR)/run.log | head -60; \
	  test $$status -eq 0 && grep -q "map_arb: [0-9]* passed, 0 failed" $(MAP_ARB_DIR)/run.log
