# =============================================================================
# window.mk : unit tests of window control and pilot tracking
# =============================================================================

WINDOW_BUILD := $(BUILD)/window
WINDOW_VEC   := $(WINDOW_BUILD)/vec
WINDOW_VFLAGS := --binary --timing --assert -O2 $(VL_OPT_FULL) $(VL_BUILD_FLAGS) -Wall \
  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL -Wno-BLKSEQ \
  -Irtl/common \
  --x-assign unique --x-initial unique

WINDOW_GUARD_SRC := rtl/window_ctrl/zb_guard_pkg.sv rtl/window_ctrl/zb_guard_cordic.sv \
  rtl/window_ctrl/zb_guard_track_eval.sv rtl/window_ctrl/zb_guard_place.sv \
  rtl/window_ctrl/zb_guard_prefix.sv rtl/window_ctrl/zb_guard_metric.sv rtl/window_ctrl/zb_guard_pipe.sv \
  rtl/window_ctrl/zb_guard_cand.sv rtl/window_ctrl/zb_guard_track_win.sv \
  rtl/window_ctrl/zb_guard_corr.sv
WINDOW_AUX_SRC := rtl/fft/zb_fft_pkg.sv rtl/common/zb_ram_2p.sv rtl/fft/zb_fft_addr.sv \
  rtl/fft/zb_fft_twiddle_rom.sv rtl/fft/zb_fft_twiddle.sv rtl/fft/zb_fft_bfly.sv \
  rtl/p1_detect/zb_p1_aux.sv
WINDOW_WC_SRC := rtl/common/zb_pkg.sv rtl/common/zb_ram_sp.sv $(WINDOW_GUARD_SRC) $(WINDOW_AUX_SRC) \
  rtl/window_ctrl/zb_symbol_timer.sv rtl/window_ctrl/zb_window_delay.sv \
  rtl/window_ctrl/zb_delay_profile.sv \
  rtl/window_ctrl/zb_win_place.sv \
  rtl/window_ctrl/zb_window_ctrl.sv dv/window/tb_window_ctrl.sv
WINDOW_PT_SRC := rtl/common/zb_pkg.sv rtl/pilot_track/zb_pilot_track_pkg.sv \
  rtl/common/zb_ram_sp.sv rtl/common/zb_ram_2p.sv rtl/common/zb_cordic_vec.sv \
  rtl/pilot_track/zb_cp_sum.sv rtl/pilot_track/zb_cpe_phase.sv \
  rtl/pilot_track/zb_loop_steer.sv rtl/pilot_track/zb_track_loops.sv rtl/pilot_track/zb_int_check.sv \
  rtl/pilot_track/zb_pilot_track.sv \
  dv/window/tb_pilot_track.sv

WINDOW_WP_SRC := rtl/common/zb_pkg.sv rtl/fft/zb_fft_pkg.sv rtl/common/zb_ram_2p.sv \
  rtl/fft/zb_fft_addr.sv rtl/fft/zb_fft_twiddle_rom.sv rtl/fft/zb_fft_twiddle.sv \
  rtl/fft/zb_fft_bfly.sv rtl/p1_detect/zb_p1_aux.sv \
  rtl/window_ctrl/zb_delay_profile.sv rtl/window_ctrl/zb_win_place.sv \
  dv/window/tb_win_place.sv

.PHONY: test-window test-window-sweep test-window-place

# Each run is a target of its own, so the runs go in parallel.
WINDOW_RUNS := wc wcs pt wp wps

.PHONY: $(addprefix window-run-,$(WINDOW_RUNS))

test-window: $(addprefix window-run-,$(WINDOW_RUNS))

# A window control run that fails passes as known only when it reached its
# summary and each of its FAIL lines is listed for window_<run> in the
# known-failing list within its figure.
define window_known
log=$(WINDOW_BUILD)/$(1).log; $(2) > $$log 2>&1; rc=$$?; cat $$log; \
if [ $$rc -ne 0 ]; then \
  grep -q "^tb_window_ctrl: .* errors$$" $$log || { echo "window-run-$(1): FAIL, no summary"; exit 1; }; \
  verdict=$$(sed -n 's/^FAIL [0-9]* //p' $$log | \
    $(PYTHON) $(TB_DIR)/known_failing.py $(TB_KNOWN) window_$(1)); \
  echo "window-run-$(1): $$(paste -sd ';' <<< "$$verdict")"; \
  [ "$$(head -1 <<< "$$verdict")" = KNOWN ]; \
fi
endef


window-run-wc: $(WINDOW_BUILD)/wc/Vtb_window_ctrl $(WINDOW_VEC)/guard_cases.txt \
               $(WINDOW_BUILD)/place/place_cases.txt
	@$(call window_known,wc,$< +vec=$(WINDOW_VEC) +place=$(WINDOW_BUILD)/place \
	  +verilator+rand+reset+2 +verilator+seed+7)

window-run-wcs: $(WINDOW_BUILD)/wcs/Vtb_window_ctrl $(WINDOW_VEC)_small/guard_cases.txt \
                $(WINDOW_BUILD)/place/place_cases.txt
	@$(call window_known,wcs,$< +vec=$(WINDOW_VEC)_small +place=$(WINDOW_BUILD)/place \
	  +verilator+rand+reset+2 +verilator+seed+9)

window-run-pt: $(WINDOW_BUILD)/pt/Vtb_pilot_track $(WINDOW_VEC)/guard_cases.txt \
               $(WINDOW_BUILD)/int_vec/int_check.txt
	$< +vec=$(WINDOW_VEC) +verilator+rand+reset+2 +verilator+seed+11

window-run-wp: $(WINDOW_BUILD)/wp/Vtb_win_place $(WINDOW_BUILD)/place/place_cases.txt
	$< +vec=$(WINDOW_BUILD)/place +verilator+rand+reset+2 +verilator+seed+17

window-run-wps: $(WINDOW_BUILD)/wps/Vtb_win_place $(WINDOW_BUILD)/place/place_cases.txt
	$< +vec=$(WINDOW_BUILD)/place +verilator+rand+reset+2 +verilator+seed+19

# delay profile jobs and placement against the generator's calculation
test-window-place: window-run-wp window-run-wps

# every guard of the 1K, 8K and 32K S2 groups under a 0 dB echo, outside CI
test-window-sweep: $(WINDOW_BUILD)/wc/Vtb_window_ctrl $(WINDOW_VEC)_sweep/guard_cases.txt \
                   $(WINDOW_BUILD)/place/place_cases.txt
	$(WINDOW_BUILD)/wc/Vtb_window_ctrl +vec=$(WINDOW_VEC)_sweep +place=$(WINDOW_BUILD)/place \
	  +verilator+rand+reset+2 +verilator+seed+13

WINDOW_GEN := dv/window/gen_window_vectors.py dv/model/zb_model/tx.py dv/model/zb_model/window.py \
  dv/model/zb_model/channel.py dv/model/zb_model/tables.py

$(WINDOW_VEC)/guard_cases.txt: $(WINDOW_GEN)
	$(PYTHON) dv/window/gen_window_vectors.py $(WINDOW_VEC)

$(WINDOW_VEC)_small/guard_cases.txt: $(WINDOW_GEN)
	$(PYTHON) dv/window/gen_window_vectors.py $(WINDOW_VEC)_small --small

$(WINDOW_VEC)_sweep/guard_cases.txt: $(WINDOW_GEN)
	$(PYTHON) dv/window/gen_window_vectors.py $(WINDOW_VEC)_sweep --sweep

$(WINDOW_BUILD)/wc/Vtb_window_ctrl: $(WINDOW_WC_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) --top-module tb_window_ctrl --Mdir $(WINDOW_BUILD)/wc \
	  $(WINDOW_WC_SRC) > $(WINDOW_BUILD)/wc.log 2>&1 || (cat $(WINDOW_BUILD)/wc.log; false)

$(WINDOW_BUILD)/wcs/Vtb_window_ctrl: $(WINDOW_WC_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) +define+ZB_SMALL --top-module tb_window_ctrl \
	  --Mdir $(WINDOW_BUILD)/wcs $(WINDOW_WC_SRC) > $(WINDOW_BUILD)/wcs.log 2>&1 \
	  || (cat $(WINDOW_BUILD)/wcs.log; false)

$(WINDOW_BUILD)/pt/Vtb_pilot_track: $(WINDOW_PT_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) --top-module tb_pilot_track --Mdir $(WINDOW_BUILD)/pt \
	  $(WINDOW_PT_SRC) > $(WINDOW_BUILD)/pt.log 2>&1 || (cat $(WINDOW_BUILD)/pt.log; false)

# =============================================================================
# Guard tracking and integer carrier check
# =============================================================================
WINDOW_TRACK_VEC := $(WINDOW_BUILD)/track_vec
WINDOW_GT_SRC := rtl/common/zb_pkg.sv rtl/common/zb_ram_sp.sv $(WINDOW_GUARD_SRC) \
  dv/window/tb_guard_track.sv
WINDOW_TRACK_GEN := dv/window/gen_track_vectors.py dv/model/zb_model/cordic.py

.PHONY: test-guard-track

test-window: test-guard-track $(WINDOW_TRACK_VEC)/gt_cases.txt

.PHONY: window-run-gt window-run-gts

test-guard-track: window-run-gt window-run-gts

window-run-gt: $(WINDOW_BUILD)/gt/Vtb_guard_track $(WINDOW_TRACK_VEC)/gt_cases.txt
	$< +vec=$(WINDOW_TRACK_VEC) +verilator+rand+reset+2 +verilator+seed+17

window-run-gts: $(WINDOW_BUILD)/gts/Vtb_guard_track $(WINDOW_TRACK_VEC)_small/gt_cases.txt
	$< +vec=$(WINDOW_TRACK_VEC)_small +verilator+rand+reset+2 +verilator+seed+19

$(WINDOW_TRACK_VEC)/gt_cases.txt: $(WINDOW_TRACK_GEN)
	$(PYTHON) dv/window/gen_track_vectors.py $(WINDOW_TRACK_VEC)

$(WINDOW_TRACK_VEC)_small/gt_cases.txt: $(WINDOW_TRACK_GEN)
	$(PYTHON) dv/window/gen_track_vectors.py $(WINDOW_TRACK_VEC)_small --small

$(WINDOW_BUILD)/gt/Vtb_guard_track: $(WINDOW_GT_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) --top-module tb_guard_track --Mdir $(WINDOW_BUILD)/gt \
	  $(WINDOW_GT_SRC) > $(WINDOW_BUILD)/gt.log 2>&1 || (cat $(WINDOW_BUILD)/gt.log; false)

$(WINDOW_BUILD)/gts/Vtb_guard_track: $(WINDOW_GT_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) +define+ZB_SMALL --top-module tb_guard_track \
	  --Mdir $(WINDOW_BUILD)/gts $(WINDOW_GT_SRC) > $(WINDOW_BUILD)/gts.log 2>&1 \
	  || (cat $(WINDOW_BUILD)/gts.log; false)

$(WINDOW_BUILD)/int_vec/int_check.txt: dv/window/gen_int_vectors.py dv/model/zb_model/pilot_track.py
	@mkdir -p $(WINDOW_BUILD)/int_vec
	$(PYTHON) dv/window/gen_int_vectors.py $(WINDOW_BUILD)/int_vec > $(WINDOW_BUILD)/int_vec/gen.log

$(WINDOW_BUILD)/place/place_cases.txt: dv/window/gen_place_vectors.py dv/model/zb_model/fft.py
	$(PYTHON) dv/window/gen_place_vectors.py $(WINDOW_BUILD)/place > /dev/null

$(WINDOW_BUILD)/wp/Vtb_win_place: $(WINDOW_WP_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) --top-module tb_win_place --Mdir $(WINDOW_BUILD)/wp \
	  $(WINDOW_WP_SRC) > $(WINDOW_BUILD)/wp.log 2>&1 || (cat $(WINDOW_BUILD)/wp.log; false)

$(WINDOW_BUILD)/wps/Vtb_win_place: $(WINDOW_WP_SRC) rtl/common/zb_assert.svh
	@mkdir -p $(WINDOW_BUILD)
	$(VERILATOR) $(WINDOW_VFLAGS) +define+ZB_SMALL --top-module tb_win_place \
	  --Mdir $(WINDOW_BUILD)/wps $(WINDOW_WP_SRC) > $(WINDOW_BUILD)/wps.log 2>&1 \
	  || (cat $(WINDOW_BUILD)/wps.log; false)
