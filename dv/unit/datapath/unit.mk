# =============================================================================
# unit.mk : datapath unit bench
# =============================================================================

UNIT_TARGETS += unit-datapath

DATAPATH_BUILDS            := default dq32_p3_m2 dq16_p1_m1
DATAPATH_PARAMS_default    :=
DATAPATH_PARAMS_dq32_p3_m2 := -GDQ_WIDTH=32 -GPORTS=3 -GMERGE_SLOTS=2
DATAPATH_PARAMS_dq16_p1_m1 := -GDQ_WIDTH=16 -GPORTS=1 -GMERGE_SLOTS=1

.PHONY: unit-datapath
unit-datapath: $(addprefix unit-datapath-,$(DATAPATH_BUILDS))

# Loop unrolling is off because the bench's per-byte loops over 256-bit beats
# otherwise grow the C++ fourfold and the build past four minutes.
unit-datapath-%:
	@mkdir -p $(BUILD_DIR)/unit/datapath/$*
	$(VERILATOR) --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal --unroll-count 1 \
	  +define+PDC_ASSERT_ON -f dv/unit/datapath/tb.f --top-module tb_pdc_datapath \
	  $(DATAPATH_PARAMS_$*) $(UNIT_CXX_UNOPTIMIZED) \
	  -Mdir $(BUILD_DIR)/unit/datapath/$* -o Vtb_pdc_datapath \
	  > $(BUILD_DIR)/unit/datapath/$*/build.log 2>&1 || (cat $(BUILD_DIR)/unit/datapath/$*/build.log; exit 1)
	$(BUILD_DIR)/unit/datapath/$*/Vtb_pdc_datapath +verilator+seed+1
