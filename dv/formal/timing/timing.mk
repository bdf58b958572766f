# =============================================================================
# timing.mk : formal proof of the timing tracker
# =============================================================================

TIMING_FORMAL_DIR := $(BUILD_DIR)/formal/timing
SBY               ?= sby

.PHONY: formal-timing
formal-timing:
	@mkdir -p $(TIMING_FORMAL_DIR)
	$(SBY) -f --prefix $(TIMING_FORMAL_DIR)/timing dv/formal/timing/timing.sby

FORMAL_TARGETS += formal-timing
