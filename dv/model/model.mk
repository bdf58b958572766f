# =============================================================================
# model.mk : Murphi models of the hazard protocol and the pick pipeline
# =============================================================================

MODEL_DIR     := $(BUILD_DIR)/model
RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  := -O2 -mcx16 -std=gnu11
MODEL_THREADS ?= 1

# Replays run on one thread, so the search stays breadth-first and every
# counterexample is a shortest one, the same in every run
REPLAY_THREADS ?= 1

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Every run is cut to finish within about two minutes on one core of a loaded
# machine. pdc_hazard_stream lets three ports write for ever. pdc_pick spreads
# three requests over two banks of one row, pdc_pick_rows over two rows of one
# bank, and pdc_pick_bank sends six requests to one row of one bank, enough
# for five real-time reads to pass an expired entry. The three pdc_pick_mixed
# runs send two rows of bank 0 and one request to bank 1, as request 1, 2 or
# 3. pdc_pick_limit sends a write to bank 1 and then four reads to bank 0 at
# RT_MAX_LINES = 1, for the handover past the rank limit. pdc_pick_run is
# pdc_pick_rows with row-hit runs of two CAS.
MODEL_RUNS := pdc_hazard pdc_hazard_stream pdc_pick pdc_pick_rows pdc_pick_bank \
              pdc_pick_mixed1 pdc_pick_mixed2 pdc_pick_mixed3 pdc_pick_limit pdc_pick_run

MODEL_SOURCE_pdc_hazard        := dv/model/pdc_hazard.m
MODEL_SOURCE_pdc_hazard_stream := dv/model/pdc_hazard.m
$(foreach run,$(filter pdc_pick%,$(MODEL_RUNS)),$(eval MODEL_SOURCE_$(run) := dv/model/pdc_pick.m))

set_const = -e 's/^\(  $(1): *\)$(2);/\1$(3);/'

MODEL_EDIT_pdc_hazard_stream := $(call set_const,STREAM,false,true) $(call set_const,READS,2,0) \
                                $(call set_const,PORTS,2,3)
MODEL_EDIT_pdc_pick          := $(call set_const,ROWS,2,1)
MODEL_EDIT_pdc_pick_rows     := $(call set_const,ONE_BANK,false,true)
MODEL_EDIT_pdc_pick_bank     := $(call set_const,REQUESTS,3,6) $(call set_const,ONE_BANK,false,true) \
                                $(call set_const,ROWS,2,1)
MODEL_EDIT_pdc_pick_mixed    := $(call set_const,MIXED,false,true) \
                                $(call set_const,SIDE_REQUESTS,REQUESTS,1) \
                                $(call set_const,SIDE_ROWS,ROWS,1)
MODEL_EDIT_pdc_pick_mixed1   := $(MODEL_EDIT_pdc_pick_mixed) $(call set_const,SIDE_AT,0,1)
MODEL_EDIT_pdc_pick_mixed2   := $(MODEL_EDIT_pdc_pick_mixed) $(call set_const,SIDE_AT,0,2)
MODEL_EDIT_pdc_pick_mixed3   := $(MODEL_EDIT_pdc_pick_mixed) $(call set_const,SIDE_AT,0,3)
MODEL_EDIT_pdc_pick_limit    := $(call set_const,REQUESTS,3,5) $(call set_const,ROWS,2,1) \
                                $(call set_const,RT_MAX_LINES,2,1) \
                                $(call set_const,SIDE_REQUESTS,REQUESTS,1) $(call set_const,SIDE_AT,0,1) \
                                $(call set_const,SIDE_WRITES,false,true) \
                                $(call set_const,MAIN_READS,false,true) \
                                $(call set_const,COVER_PAST_LIMIT,false,true)
MODEL_EDIT_pdc_pick_run      := $(call set_const,ONE_BANK,false,true) $(call set_const,MIN_RUN,1,2)

# Deadlock: the hazard model proves progress with its liveness property, the
# pick model stops on a stuttering state. The pick model trades memory for
# time.
$(foreach run,$(MODEL_RUNS),$(eval MODEL_DEADLOCK_$(run) := $(if $(filter pdc_pick%,$(run)),stuttering,off)))
$(foreach run,$(MODEL_RUNS),$(eval MODEL_FLAGS_$(run) := $(if $(filter pdc_pick%,$(run)),--pack-state off)))

# Switches cleared one at a time; each must give a counterexample
REPLAY_pdc_hazard    := WRITE_HOLD IN_SPLIT_COMPARE READ_DEPENDS RETRY_LOOKS_UP PARK_ORDER
REPLAY_pdc_pick      := KILL_STALE SKIP_TOUCHED HIT_FROM_COMMAND DEP_MASK_ISSUING ONE_AGE_PER_RANK \
                        RT_WAITS_FOR_AGE
REPLAY_pdc_pick_rows := TURN_NEEDS_BANK RESERVED_WAITS
REPLAY_pdc_pick_bank := FREE_TAKE_NO_RT SPACED_HANDOVER FREE_TAKE_CLEARS
REPLAY_pdc_hazard_stream := PARK_ON_YIELD
REPLAY_pdc_pick_limit := PAST_RANK_LIMIT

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
