# =============================================================================
# coverage.mk : coverage build of the top-level bench, runs and merge
# =============================================================================

# This file is read before tb.mk, so names from tb.mk appear only in recipes.
COV_DIR      := $(BUILD)/cov
COV_SIM      := $(COV_DIR)/build/Vzb_tb_top
COV_YAML     := $(sort $(wildcard dv/tests/cases/*.yaml))
COV_SMALL    := $(basename $(notdir $(shell grep -l -E '^build:[[:space:]]*small' $(COV_YAML) /dev/null)))
COV_CASES    ?= $(filter-out $(COV_SMALL),$(basename $(notdir $(COV_YAML))))

# A representative subset, selected with COV_SET=short, that reaches every
# FFT size and guard, MISO, rotated constellations, both FEF kinds, sink
# stalls and the P1 outcomes in far less time than every case.
COV_SHORT := p1_false_peaks_32k miso_dx6_dy2_phase track_ramp_8k sfn_late_lock_dx12 \
             cold_acq_2k_rot fft_size_change_1k_gi128 awgn_1k p1_to_llr_1k_ideal p2_segments_1k \
             backpressure_1k cold_start_1k fc_backpressure_1k mid_frame_commit_segments \
             fft_size_change_stale_bank llr_quality_1k rotated_fade_1k rotated_short_block_1k \
             rotated_sink_stall sink_stall_1k miso_dx3_1k miso_dx6_1k miso_dx12_1k \
             fef_between_frames_1k fef_open_between_frames_1k fef_only_1k noise_only \
             p1_false_peaks_1k p1_late_path_1k p1_lost_burst search_mid_frame_1k signal_loss_1k \
             int_slip_1k p1_during_profile_job guard_echo_1k_19_256_p50 advance_clamp_1k \
             eqcell_dx12_1k eqcell_dx24_2k fef_p1_lost_1k
ifeq ($(COV_SET),short)
COV_CASES := $(COV_SHORT)
endif
COV_BENCH    ?= hard_reset soft_reset apb_errors reg_map bank_commit reg_update
COV_BASE     := awgn_1k
COV_TIMEOUT  ?= 3600
COV_FLAGS    := --coverage-line --coverage-user

# cases at 8K and above run longest, so they start first
COV_FIRST := $(basename $(notdir $(shell grep -l -E '^[[:space:]]+size:[[:space:]]*(8|16|32)K' \
               $(COV_YAML) /dev/null)))
COV_RUNS  := $(filter $(COV_FIRST),$(COV_CASES)) $(filter-out $(COV_FIRST),$(COV_CASES)) \
             $(addprefix bench_,$(COV_BENCH))
COV_DATA  := $(foreach r,$(COV_RUNS),$(COV_DIR)/runs/$(r)/coverage.dat)

.PHONY: coverage build-cov

build-cov: $(COV_SIM)
coverage: $(COV_DIR)/report.txt
	@cat $<

# =============================================================================
# Build
# =============================================================================
# As the Large bench build, with line, branch and covergroup points. The file
# that holds the bench's initial block is compiled without optimization.
$(COV_SIM): $(wildcard dv/tb/*.sv) dv/tb/tb.vlt dv/lint/zb_waivers.vlt sw/zb_ofdm_regs.h \
            rtl/zb_large.f $(wildcard rtl/*/*.sv rtl/*/*.svh)
	@mkdir -p $(@D)
	sed -n -E \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$$/`define \1 32'"'"'h\2/p' \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$$/`define \1 \2/p' \
	  $(TB_HEADER) > $(@D)/zb_ofdm_regs.svh
	$(VERILATOR) $(TB_VFLAGS) $(COV_FLAGS) -Mdir $(@D) $(TB_WAIVERS) -f rtl/zb_large.f \
	  +incdir+$(@D) $(TB_SOURCES) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	{ $(TB_OBJMAKE) V$(TB_TOP)__pch.h.fast.gch && \
	  largest=$$(basename $$(ls -S $(@D)/*.cpp | head -1) .cpp).o && \
	  $(TB_OBJMAKE) --eval="$$largest: override OPT_FAST := -O0" \
	    --eval="$$largest: override VK_PCH_I_FAST :=" $$largest V$(TB_TOP); } \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# =============================================================================
# Runs
# =============================================================================
# Each run plays a copy of the case inputs in a folder of its own, so it never
# shares an output file with the test run of the same case. A run that fails
# in the bench writes no coverage file and is listed by the report.
cov_case = $(if $(filter bench_%,$(1)),$(COV_BASE),$(1))
cov_args = $(if $(filter bench_%,$(1)),+test=$(patsubst bench_%,%,$(1)))

define COV_RUN_RULE
$(COV_DIR)/runs/$(1)/coverage.dat: $(COV_SIM) $(BUILD)/cases/$(call cov_case,$(1))/generated
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@sed 's|^|$(BUILD)/cases/$(call cov_case,$(1))/|' $(BUILD)/cases/$(call cov_case,$(1))/inputs \
	  | xargs cp -t $$(@D)
	@seed=$$$$(sed -n -E 's/^seed[[:space:]]*=[[:space:]]*([0-9]+).*/\1/p' $$(@D)/case.cfg); \
	  timeout $(COV_TIMEOUT) $(COV_SIM) +case_dir=$$(@D) +verilator+rand+reset+2 \
	    +verilator+seed+$$$${seed:-1} +verilator+coverage+file+$$@ $(call cov_args,$(1)) \
	    > $$(@D)/tb.log 2>&1; \
	  echo "$$$$(grep -m1 -o 'TB RESULT: [A-Z]*' $$(@D)/tb.log || echo 'TB RESULT: NONE') $(1)"
endef

$(foreach r,$(COV_RUNS),$(eval $(call COV_RUN_RULE,$(r))))

# =============================================================================
# Merge and report
# =============================================================================
$(COV_DIR)/report.txt: $(COV_DATA) dv/tb/coverage_report.py
	@files=$$(for f in $(COV_DATA); do [ -s $$f ] && echo $$f; done); \
	  missing=$$(for f in $(COV_DATA); do [ -s $$f ] || basename $$(dirname $$f); done); \
	  verilator_coverage --write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1 || \
	    { cat $(COV_DIR)/merge.log; exit 1; }; \
	  { echo "runs with coverage data: $$(echo $$files | wc -w) of $(words $(COV_DATA))"; \
	    [ -z "$$missing" ] || echo "runs without data:" $$missing; echo; \
	    $(PYTHON) dv/tb/coverage_report.py $(COV_DIR)/merged.dat; } > $@.tmp || \
	    { cat $@.tmp; exit 1; }; \
	  mv $@.tmp $@
