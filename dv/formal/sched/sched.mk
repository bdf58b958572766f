# =============================================================================
# sched.mk : age-bound proof of the scheduler
# =============================================================================

SCHED_FORMAL_DIR      := $(BUILD_DIR)/formal/sched
SCHED_SIM_DIR         := $(BUILD_DIR)/formal/sched_sim
SCHED_SIM_CLOCKS      ?= 200000
SCHED_DIRECTED_CLOCKS ?= 20000
SCHED_HIT_CLOCKS      ?= 100000
SCHED_SIM_PARAMS      ?=
SBY                   ?= sby

# Build one testbench: directory, parameters
define sched_sim_build
	@mkdir -p $(1)
	$(VERILATOR) --binary --timing --assert +define+PDC_ASSERT_ON -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/formal/sched/tb.f --top-module tb_pdc_sched_fv $(2) -Mdir $(1) \
	  -o tb_pdc_sched_fv -j 2 -O1 >$(1)/build.log 2>&1 \
	  || (tail -40 $(1)/build.log; exit 1)
endef

# Run every entry of one build: directory, clocks
define sched_sim_entries
	@for entry in 0 1 2 3 4 5 6 7; do \
	  $(1)/tb_pdc_sched_fv +entry=$$entry +clocks=$(2) \
	    +verilator+seed+1 >$(1)/entry$$entry.log 2>&1; \
	  status=$$?; echo "$(notdir $(1)): $$(grep "sched_fv:" $(1)/entry$$entry.log || tail -5 $(1)/entry$$entry.log)"; \
	  test $$status -eq 0 && grep -q "sched_fv: entry" $(1)/entry$$entry.log || exit 1; \
	done
endef

.PHONY: formal-sched formal-sched-service formal-sched-narrow formal-sched-sim
FORMAL_TARGETS += formal-sched formal-sched-sim

formal-sched:
	@mkdir -p $(SCHED_FORMAL_DIR)
	$(SBY) -f --sequential --prefix $(SCHED_FORMAL_DIR)/sched dv/formal/sched/sched.sby \
	  cover shape phases gap turns order

# The holder service whole and its phase with the holder's row open, by
# k-induction, neither of which has been proved, so they stay outside the
# formal target
formal-sched-service:
	@mkdir -p $(SCHED_FORMAL_DIR)
	$(SBY) -f --sequential --prefix $(SCHED_FORMAL_DIR)/sched dv/formal/sched/sched.sby service hit

# The miss and closed phases from reset on one bank, the run that reaches the
# planted faults of the phases. It repeats what phases proves, so it stays
# outside the formal target.
formal-sched-narrow:
	@mkdir -p $(SCHED_FORMAL_DIR)
	$(SBY) -f --prefix $(SCHED_FORMAL_DIR)/sched dv/formal/sched/sched.sby narrow

# The same properties as concurrent SVA in Verilator, once per queue entry,
# on random traffic and on the two directed patterns that starved an entry
# under the earlier offer rule. The last run is the random traffic that broke
# the first derivation of the hit phase, with legality at 45 percent of its
# scale and requests to bank 0 of both bank groups.
formal-sched-sim:
	$(call sched_sim_build,$(SCHED_SIM_DIR),$(SCHED_SIM_PARAMS))
	$(call sched_sim_build,$(SCHED_SIM_DIR)_directed1,$(SCHED_SIM_PARAMS) -GDIRECTED=1)
	$(call sched_sim_build,$(SCHED_SIM_DIR)_directed2,$(SCHED_SIM_PARAMS) -GDIRECTED=2)
	$(call sched_sim_entries,$(SCHED_SIM_DIR),$(SCHED_SIM_CLOCKS))
	$(call sched_sim_entries,$(SCHED_SIM_DIR)_directed1,$(SCHED_DIRECTED_CLOCKS))
	$(call sched_sim_entries,$(SCHED_SIM_DIR)_directed2,$(SCHED_DIRECTED_CLOCKS))
	@$(SCHED_SIM_DIR)/tb_pdc_sched_fv +entry=0 +clocks=$(SCHED_HIT_CLOCKS) +verilator+seed+8 \
	  +legal_scale=45 +bank_mask=4 >$(SCHED_SIM_DIR)/hit_phase.log 2>&1; \
	  status=$$?; echo "hit_phase: $$(grep "sched_fv: longest phases" $(SCHED_SIM_DIR)/hit_phase.log || tail -5 $(SCHED_SIM_DIR)/hit_phase.log)"; \
	  test $$status -eq 0 && grep -q "sched_fv: entry" $(SCHED_SIM_DIR)/hit_phase.log
