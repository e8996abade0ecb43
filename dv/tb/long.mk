# =============================================================================
# long.mk : top-level runs kept out of CI
# =============================================================================

LONG_CASE_YAML  := $(sort $(wildcard dv/tests/cases/long/*.yaml))
LONG_CASE_NAMES := $(basename $(notdir $(LONG_CASE_YAML)))
ACQ_SWEEP_YAML  := dv/tests/cases/sweep/acq_sweep.yaml
LONG_SIM        := $(BUILD)/tb_large/Vzb_tb_top
LONG_SMALL      := $(basename $(notdir $(shell grep -l -E '^build:[[:space:]]*small' \
                     $(LONG_CASE_YAML) /dev/null)))
LONG_CASES      := $(BUILD)/cases/long

.PHONY: test-long test-sfn-echo-long test-track-200 test-acq-sweep test-sfn-late-32k \
        test-profile-axis-32k test-track-edge-32k test-wzone-long test-drift-32k \
        test-loss-draw

# =============================================================================
# Long cases
# =============================================================================
# Each runs like a CI case, from its own folder of case YAMLs, on the Large
# build, or on the Small build where its YAML holds "build: small". This file
# is read before tb.mk, so it names the benches itself.
long_sim = $(if $(filter $(1),$(LONG_SMALL)),$(BUILD)/tb_small/Vzb_tb_top,$(LONG_SIM))

define LONG_CASE_RULE
.PHONY: tb-run-$(1)
tb-run-$(1): $(call long_sim,$(1)) $(LONG_CASES)/$(1)/generated
	@dv/tb/run_case.sh $(1) $$< $(LONG_CASES)/$(1) $(LONG_CASES)/$(1)
endef

$(foreach c,$(LONG_CASE_NAMES),$(eval $(call LONG_CASE_RULE,$(c))))

test-sfn-echo-long: tb-run-sfn_echo_32k_frames
test-track-200: tb-run-track_ramp_8k_200
test-sfn-late-32k: tb-run-sfn_late_lock_32k
test-profile-axis-32k: tb-run-weak_echo_axis_32k
test-track-edge-32k: tb-run-track_window_before_p1_32k
test-wzone-long: $(addprefix tb-run-,$(filter wzone_%,$(LONG_CASE_NAMES)))
test-drift-32k: $(addprefix tb-run-,$(filter drift_32k_%,$(LONG_CASE_NAMES)))
test-loss-draw: $(addprefix tb-run-,$(filter loss_draw_%,$(LONG_CASE_NAMES)))
test-long: $(addprefix tb-run-,$(LONG_CASE_NAMES))

# =============================================================================
# Cold acquisition sweep
# =============================================================================
# Cases run JOBS at a time, and the figure is printed with every miss.
test-acq-sweep: $(LONG_SIM) $(ACQ_SWEEP_YAML)
	@dv/tb/run_sweep.sh $(ACQ_SWEEP_YAML) $< $(BUILD)/sweep/acq $(JOBS)
