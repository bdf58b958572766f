# =============================================================================
# unit.mk : pdc_sched unit testbench
# =============================================================================

SCHED_DIR    := $(BUILD_DIR)/unit/sched
SCHED_BUILDS := default dq16_x8_r2_d8

SCHED_PARAMS_default      :=
SCHED_PARAMS_dq16_x8_r2_d8 := -GDQ_WIDTH=16 -GDEVICE_WIDTH=8 -GRANKS=2 -GQUEUE_DEPTH=8

.PHONY: unit-sched
UNIT_TARGETS += unit-sched

unit-sched: $(addprefix unit-sched-,$(SCHED_BUILDS))

unit-sched-%:
	@mkdir -p $(SCHED_DIR)/$*
	$(VERILATOR) --binary --timing --assert +define+PDC_ASSERT_ON -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/unit/sched/tb.f --top-module tb_pdc_sched $(SCHED_PARAMS_$*) \
	  -Mdir $(SCHED_DIR)/$* -o tb_pdc_sched -j 2 -O1 $(UNIT_CXX_LIGHT) \
	  >$(SCHED_DIR)/$*/build.log 2>&1 \
	  || (tail -40 $(SCHED_DIR)/$*/build.log; exit 1)
	$(SCHED_DIR)/$*/tb_pdc_sched +verilator+seed+1 >$(SCHED_DIR)/$*/run.log 2>&1; \
	  status=$$?; cat $(SCHED_DIR)/$*/run.log; test $$status -eq 0
	@grep -q "sched: [0-9]* passed, 0 failed" $(SCHED_DIR)/$*/run.log
