# =============================================================================
# unit.mk : PHY, device and DFI checker model self-test
# =============================================================================

MODELS_DIR    := $(BUILD_DIR)/models
MODELS_FLAGS  := --binary --timing --assert -j 2 +define+PDC_ASSERT_ON \
                 -Wno-fatal -Wno-lint -Wno-style --top-module tb_pdc_models \
                 $(UNIT_CXX_UNOPTIMIZED)
MODELS_BUILDS := dq64_x16_r2 dq16_x8_r1
MODELS_PARAMS_dq64_x16_r2 := -GDQ_WIDTH=64 -GDEVICE_WIDTH=16 -GRANKS=2
MODELS_PARAMS_dq16_x8_r1  := -GDQ_WIDTH=16 -GDEVICE_WIDTH=8 -GRANKS=1

.PHONY: unit-models
UNIT_TARGETS += unit-models

unit-models: $(addprefix unit-models-,$(MODELS_BUILDS))

# The self-test raises errors on purpose, so the error limit is lifted and
# the pass/fail line decides.
unit-models-%:
	@mkdir -p $(MODELS_DIR)/$*
	$(VERILATOR) $(MODELS_FLAGS) $(MODELS_PARAMS_$*) -f dv/unit/models/tb.f \
	  --Mdir $(MODELS_DIR)/$*/obj -o tb_pdc_models \
	  > $(MODELS_DIR)/$*/build.log 2>&1 || (tail -40 $(MODELS_DIR)/$*/build.log; exit 1)
	$(MODELS_DIR)/$*/obj/tb_pdc_models +verilator+seed+1 +verilator+error+limit+1000000 \
	  > $(MODELS_DIR)/$*/run.log 2>&1; status=$$?; \
	  grep -E "^models:" $(MODELS_DIR)/$*/run.log | grep -v " pass "; \
	  test $$status -eq 0 && grep -q "^models: [0-9]* passed, 0 failed" $(MODELS_DIR)/$*/run.log
