# =============================================================================
# sched.mk : age-bound proof of the scheduler
# =============================================================================

SCHED_FORMAL_DIR := $(BUILD_DIR)/formal/sched
SBY              ?= sby

.PHONY: formal-sched
FORMAL_TARGETS += formal-sched
formal-sched:
	@mkdir -p $(SCHED_FORMAL_DIR)
	$(SBY) -f --prefix $(SCHED_FORMAL_DIR)/sched dv/formal/sched/sched.sby
