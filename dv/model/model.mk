# =============================================================================
# model.mk : Murphi models of the hazard protocol and the pick pipeline
# =============================================================================

MODEL_DIR     := $(BUILD_DIR)/model
RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  := -O2 -mcx16 -std=gnu11
MODEL_THREADS ?= 2

# Deadlock: the hazard model proves progress with its liveness property, the
# pick model stops on a stuttering state.
MODEL_DEADLOCK_pdc_hazard := off
MODEL_DEADLOCK_pdc_pick   := stuttering

# The pick model trades memory for time to stay within five minutes
MODEL_FLAGS_pdc_hazard :=
MODEL_FLAGS_pdc_pick   := --pack-state off

# Switches cleared one at a time; each must give a counterexample
REPLAY_pdc_hazard := WRITE_HOLD IN_SPLIT_COMPARE READ_DEPENDS RETRY_LOOKS_UP PARK_ORDER
REPLAY_pdc_pick   := KILL_STALE SKIP_TOUCHED HIT_FROM_COMMAND DEP_MASK_ISSUING TURN_NEEDS_BANK \
                     ONE_AGE_PER_RANK RESERVED_WAITS AGE_AFTER_RT

.PHONY: model model-pdc_hazard model-pdc_pick model-replay
model: model-pdc_hazard model-pdc_pick model-replay

# -----------------------------------------------------------------------------
# Shipped models: must finish with no error
# -----------------------------------------------------------------------------

model-pdc_hazard model-pdc_pick: model-%: dv/model/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection $(MODEL_DEADLOCK_$*) \
	  $(MODEL_FLAGS_$*) --output $(MODEL_DIR)/$*.c $<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	$(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	  status=$$?; tail -4 $(MODEL_DIR)/$*.log; \
	  test $$status -eq 0 && grep -q "No error found" $(MODEL_DIR)/$*.log

# -----------------------------------------------------------------------------
# Counterexample replays: each cleared switch must fail
# -----------------------------------------------------------------------------

model-replay:
	@mkdir -p $(MODEL_DIR)/replay
	@set -e; for model in pdc_hazard pdc_pick; do \
	  for switch in $$( [ $$model = pdc_hazard ] && echo "$(REPLAY_pdc_hazard)" || echo "$(REPLAY_pdc_pick)" ); do \
	    name=$(MODEL_DIR)/replay/$${model}_$$switch; \
	    sed "s/^\(  $$switch: *\)true;/\1false;/" dv/model/$$model.m > $$name.m; \
	    grep -q "^  $$switch: *false;" $$name.m; \
	    deadlock=$$( [ $$model = pdc_hazard ] && echo off || echo stuttering ); \
	    flags=$$( [ $$model = pdc_hazard ] && echo "$(MODEL_FLAGS_pdc_hazard)" || echo "$(MODEL_FLAGS_pdc_pick)" ); \
	    $(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection $$deadlock \
	      $$flags --output $$name.c $$name.m; \
	    $(MODEL_CC) $(MODEL_CFLAGS) -o $$name $$name.c -lpthread; \
	    if $$name > $$name.log 2>&1; then \
	      echo "$$model with $$switch cleared: no counterexample"; exit 1; \
	    fi; \
	    grep -q "error trace for the error" $$name.log; \
	    echo "$$model with $$switch cleared: $$(grep -A2 'error trace for the error' $$name.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	  done; \
	done
