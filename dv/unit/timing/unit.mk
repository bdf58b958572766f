# =============================================================================
# unit.mk : timing tracker unit testbench
# =============================================================================

TIMING_UNIT_DIR    := $(BUILD_DIR)/unit/timing
TIMING_UNIT_BUILDS := x16_r1 x16_r2 x8_r1 x8_r2
TIMING_UNIT_SEED   ?= 1

TIMING_PARAMS_x16_r1 := -GDEVICE_WIDTH=16 -GRANKS=1
TIMING_PARAMS_x16_r2 := -GDEVICE_WIDTH=16 -GRANKS=2
TIMING_PARAMS_x8_r1  := -GDEVICE_WIDTH=8 -GRANKS=1
TIMING_PARAMS_x8_r2  := -GDEVICE_WIDTH=8 -GRANKS=2

.PHONY: unit-timing
unit-timing: $(addprefix unit-timing-,$(TIMING_UNIT_BUILDS))

# The summary line decides, so a crash or a missing line fails the build
unit-timing-%:
	@mkdir -p $(TIMING_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 +define+PDC_ASSERT_ON \
	  -f dv/unit/timing/tb.f --top-module tb_pdc_timing $(TIMING_PARAMS_$*) \
	  --Mdir $(TIMING_UNIT_DIR)/$* -o sim > $(TIMING_UNIT_DIR)/$*.build.log 2>&1 \
	  || (cat $(TIMING_UNIT_DIR)/$*.build.log; exit 1)
	$(TIMING_UNIT_DIR)/$*/sim +seed=$(TIMING_UNIT_SEED) > $(TIMING_UNIT_DIR)/$*.log 2>&1 \
	  || (cat $(TIMING_UNIT_DIR)/$*.log; exit 1)
	@grep '^timing: [0-9]* passed, [0-9]* failed$$' $(TIMING_UNIT_DIR)/$*.log | sed 's/^/$*: /'
	@grep -q '^timing: [0-9]* passed, 0 failed$$' $(TIMING_UNIT_DIR)/$*.log

UNIT_TARGETS += unit-timing
