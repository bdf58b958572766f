# =============================================================================
# model.mk : Murphi models of the hazard protocol and the pick pipeline
# =============================================================================

MODEL_DIR     := $(BUILD_DIR)/model
RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  := -O2 -mcx16 -std=gnu11
MODEL_THREADS ?= 2

# Replays run on one thread, so the search stays breadth-first and every
# counterexample is a shortest one, the same in every run
REPLAY_THREADS ?= 1

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# The pick model runs three times, each small enough to finish within five
# minutes on two threads of a loaded machine. pdc_pick spreads three requests
# over two banks of one row, pdc_pick_rows over two rows of one bank, and
# pdc_pick_bank sends six requests to one row of one bank, enough for five
# real-time reads to pass an expired entry.
MODEL_RUNS := pdc_hazard pdc_pick pdc_pick_rows pdc_pick_bank

MODEL_SOURCE_pdc_hazard    := dv/model/pdc_hazard.m
MODEL_SOURCE_pdc_pick      := dv/model/pdc_pick.m
MODEL_SOURCE_pdc_pick_rows := dv/model/pdc_pick.m
MODEL_SOURCE_pdc_pick_bank := dv/model/pdc_pick.m

MODEL_EDIT_pdc_pick      := -e 's/^\(  ROWS: *\)2;/\11;/'
MODEL_EDIT_pdc_pick_rows := -e 's/^\(  ONE_BANK: *\)false;/\1true;/'
MODEL_EDIT_pdc_pick_bank := -e 's/^\(  REQUESTS: *\)3;/\16;/' -e 's/^\(  ONE_BANK: *\)false;/\1true;/' \
                            -e 's/^\(  ROWS: *\)2;/\11;/'

# Deadlock: the hazard model proves progress with its liveness property, the
# pick model stops on a stuttering state.
MODEL_DEADLOCK_pdc_hazard    := off
MODEL_DEADLOCK_pdc_pick      := stuttering
MODEL_DEADLOCK_pdc_pick_rows := stuttering
MODEL_DEADLOCK_pdc_pick_bank := stuttering

# The pick model trades memory for time to stay within five minutes
MODEL_FLAGS_pdc_hazard    :=
MODEL_FLAGS_pdc_pick      := --pack-state off
MODEL_FLAGS_pdc_pick_rows := --pack-state off
MODEL_FLAGS_pdc_pick_bank := --pack-state off

# Switches cleared one at a time; each must give a counterexample
REPLAY_pdc_hazard    := WRITE_HOLD IN_SPLIT_COMPARE READ_DEPENDS RETRY_LOOKS_UP PARK_ORDER
REPLAY_pdc_pick      := KILL_STALE SKIP_TOUCHED HIT_FROM_COMMAND DEP_MASK_ISSUING ONE_AGE_PER_RANK \
                        RT_WAITS_FOR_AGE
REPLAY_pdc_pick_rows := TURN_NEEDS_BANK RESERVED_WAITS
REPLAY_pdc_pick_bank := FREE_TAKE_NO_RT SPACED_HANDOVER

.PHONY: model model-tools model-replay $(addprefix model-,$(MODEL_RUNS))
model: $(addprefix model-,$(MODEL_RUNS)) model-replay

# rumur may be missing from the machine image. The Debian package is then
# installed, as .ci/run does for its packages.
model-tools:
	@command -v $(RUMUR) > /dev/null || { apt-get update -q && \
	  DEBIAN_FRONTEND=noninteractive apt-get install -y -q rumur; }
	@$(RUMUR) --version

# -----------------------------------------------------------------------------
# Shipped models: must finish with no error
# -----------------------------------------------------------------------------

$(addprefix model-,$(MODEL_RUNS)): model-%: model-tools
	@mkdir -p $(MODEL_DIR)
	sed -e '' $(MODEL_EDIT_$*) $(MODEL_SOURCE_$*) > $(MODEL_DIR)/$*.m
	test $$(diff $(MODEL_SOURCE_$*) $(MODEL_DIR)/$*.m | grep -c '^>') -eq $(words $(filter -e,$(MODEL_EDIT_$*)))
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection $(MODEL_DEADLOCK_$*) \
	  $(MODEL_FLAGS_$*) --output $(MODEL_DIR)/$*.c $(MODEL_DIR)/$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	$(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	  status=$$?; tail -4 $(MODEL_DIR)/$*.log; \
	  test $$status -eq 0 && grep -q "No error found" $(MODEL_DIR)/$*.log

# -----------------------------------------------------------------------------
# Counterexample replays: each cleared switch must fail
# -----------------------------------------------------------------------------

model-replay: model-tools
	@mkdir -p $(MODEL_DIR)/replay
	@set -e; $(foreach run,$(MODEL_RUNS),for switch in $(REPLAY_$(run)); do \
	  name=$(MODEL_DIR)/replay/$(run)_$$switch; \
	  sed -e '' $(MODEL_EDIT_$(run)) -e "s/^\(  $$switch: *\)true;/\1false;/" \
	    $(MODEL_SOURCE_$(run)) > $$name.m; \
	  grep -q "^  $$switch: *false;" $$name.m; \
	  test $$(diff $(MODEL_SOURCE_$(run)) $$name.m | grep -c '^>') -eq $(words -e $(filter -e,$(MODEL_EDIT_$(run)))); \
	  $(RUMUR) --quiet --threads $(REPLAY_THREADS) --deadlock-detection $(MODEL_DEADLOCK_$(run)) \
	    $(MODEL_FLAGS_$(run)) --output $$name.c $$name.m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$name $$name.c -lpthread; \
	  if $$name > $$name.log 2>&1; then \
	    echo "$(run) with $$switch cleared: no counterexample"; exit 1; \
	  fi; \
	  grep -q "error trace for the error" $$name.log; \
	  echo "$(run) with $$switch cleared: $$(grep -A2 'error trace for the error' $$name.log | tail -1 | sed 's/^[[:space:]]*//')" \
	    "($$(grep -c '^Rule ' $$name.log) steps)"; \
	done;)
