# =============================================================================
# p1.mk : P1 detector unit test
# =============================================================================

P1_DIR     := dv/p1
P1_BUILD   := $(BUILD)/p1
P1_CASES   := main noise echo false reset chain chain_loads prefix1k prefix32k
P1_SWEEPS  := echo_decode
P1_RTL     := rtl/common/zb_pkg.sv rtl/fft/zb_fft_pkg.sv rtl/common/zb_fifo.sv \
              rtl/common/zb_ram_2p.sv rtl/common/zb_cordic_vec.sv rtl/common/zb_cordic_rot.sv \
              rtl/fft/zb_fft_addr.sv rtl/fft/zb_fft_twiddle_rom.sv rtl/fft/zb_fft_twiddle.sv \
              rtl/fft/zb_fft_bfly.sv rtl/input_cond/zb_input_cond.sv \
              rtl/p1_detect/zb_p1_tables.sv rtl/p1_detect/zb_p1_history.sv \
              rtl/p1_detect/zb_p1_corr.sv rtl/p1_detect/zb_p1_peak.sv \
              rtl/p1_detect/zb_p1_aux.sv rtl/p1_detect/zb_p1_int_search.sv \
              rtl/p1_detect/zb_p1_decode.sv rtl/p1_detect/zb_p1_detect.sv
P1_VFLAGS  := --binary --timing --assert -Wall --top-module tb_p1_detect \
              --x-initial unique --x-assign unique --timescale 1ns/1ps -O2 $(VL_OPT_FULL) $(VL_BUILD_FLAGS) \
              +incdir+rtl/common

.PHONY: test-p1

$(P1_BUILD)/Vtb_p1_detect: $(P1_RTL) $(P1_DIR)/tb_p1_detect.sv $(P1_DIR)/p1.vlt \
                           rtl/common/zb_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(P1_VFLAGS) -Mdir $(@D)/obj $(P1_DIR)/p1.vlt $(P1_RTL) \
	  $(P1_DIR)/tb_p1_detect.sv > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	cp $(@D)/obj/Vtb_p1_detect $@

# Each case is a target of its own and leaves a result file, so the cases go
# in parallel and every one is counted even when an earlier one failed.
.PHONY: $(addprefix p1-run-,$(P1_CASES))

$(addprefix p1-run-,$(P1_CASES)): p1-run-%: $(P1_BUILD)/Vtb_p1_detect
	@d=$(P1_BUILD)/$*; rm -f $$d/result; \
	if ! $(PYTHON) $(P1_DIR)/p1_gen.py gen $$d --case $*; then \
	  echo "$*: FAIL (generation)"; mkdir -p $$d; echo FAIL > $$d/result; \
	elif $(P1_BUILD)/Vtb_p1_detect +dir=$$d +verilator+rand+reset+2 \
	       > $$d/sim.log 2>&1 && ! grep -q "assertion" $$d/sim.log && \
	     $(PYTHON) $(P1_DIR)/p1_gen.py check $$d; then \
	  echo PASS > $$d/result; \
	else tail -5 $$d/sim.log; echo "$*: FAIL"; echo FAIL > $$d/result; fi

# A sweep passes as KNOWN when every failed check is listed for it in the
# known-failing list of the top-level runs, within its figure.
test-p1: $(addprefix p1-run-,$(P1_CASES) $(P1_SWEEPS))
	@fails=0; \
	for c in $(P1_CASES) $(P1_SWEEPS); do \
	  case "$$(cut -d' ' -f1 $(P1_BUILD)/$$c/result 2>/dev/null)" in \
	    PASS | KNOWN) ;; \
	    *) fails=$$((fails + 1)) ;; \
	  esac; \
	done; \
	echo "test-p1: $$fails of $(words $(P1_CASES) $(P1_SWEEPS)) cases failed"; \
	test $$fails -eq 0

# =============================================================================
# Decode under a 0 dB echo
# =============================================================================
# P1s under a 0 dB echo swept in delay and phase up to the 32K quarter guard,
# at the reset thresholds, in eight runs of about 20 seconds. The runs take
# the team's carrier map and three maps of runs and gaps of 1 to 6 carriers
# in turn.
P1_DECODE_CHUNKS := 0 1 2 3 4 5 6 7
P1_DECODE_DIR    := $(P1_BUILD)/echo_decode

.PHONY: p1-run-echo_decode $(addprefix p1-decode-chunk-,$(P1_DECODE_CHUNKS))

$(addprefix p1-decode-chunk-,$(P1_DECODE_CHUNKS)): p1-decode-chunk-%: $(P1_BUILD)/Vtb_p1_detect
	@d=$(P1_DECODE_DIR)/chunk$*; rm -rf $$d; \
	$(PYTHON) $(P1_DIR)/p1_echo_decode.py gen $$d --chunk $* --chunks $(words $(P1_DECODE_CHUNKS)) && \
	$(P1_BUILD)/Vtb_p1_detect +dir=$$d +verilator+rand+reset+2 > $$d/sim.log 2>&1 && \
	! grep -q "assertion" $$d/sim.log && touch $$d/done || tail -5 $$d/sim.log

p1-run-echo_decode: $(addprefix p1-decode-chunk-,$(P1_DECODE_CHUNKS))
	@d=$(P1_DECODE_DIR); rm -f $$d/result; \
	$(PYTHON) $(P1_DIR)/p1_echo_decode.py report $(addprefix $(P1_DECODE_DIR)/chunk,$(P1_DECODE_CHUNKS)) \
	  > $$d/report.log 2>&1; \
	cat $$d/report.log; \
	verdict=$$(sed -n 's/^failed: //p' $$d/report.log | tr ';' '\n' | \
	  $(PYTHON) $(TB_DIR)/known_failing.py $(TB_KNOWN) p1_echo_decode); \
	status=$$(head -1 <<< "$$verdict"); \
	[ -s $$d/report.log ] && tail -1 $$d/report.log | grep -q -E '^(passed|failed: )' || status=FAIL; \
	[ "$$status" = STALE ] && status="PASS stale, listed as known failing"; \
	echo "$$status" > $$d/result; \
	echo "echo_decode: $$status $$(tail -n +2 <<< "$$verdict" | paste -sd ';')"

# the same runs against the bit-true model, outside CI (about three minutes on two jobs)
.PHONY: p1-echo-decode-model

p1-echo-decode-model: $(addprefix p1-decode-chunk-,$(P1_DECODE_CHUNKS))
	@$(PYTHON) $(P1_DIR)/p1_echo_decode.py model $(addprefix $(P1_DECODE_DIR)/chunk,$(P1_DECODE_CHUNKS))

# floating-point part A alignment rules under a 0 dB echo, outside CI (about
# four minutes)
.PHONY: p1-echo-float

p1-echo-float:
	$(PYTHON) $(P1_DIR)/p1_echo_float.py

# correlator metrics of P1 and data-symbol prefixes, outside CI (about two minutes)
.PHONY: p1-metric

p1-metric:
	$(PYTHON) $(P1_DIR)/p1_metric.py

# FRAC under a 0 dB echo, outside CI (about five minutes on three jobs). The
# bench sweeps delay and phase up to the longest guard, and the TRACK runs add
# the residual that the carrier loop leaves.
P1_ECHO_CHUNKS := 0 1 2 3 4 5 6 7
P1_ECHO_DIR    := $(P1_BUILD)/echo_sweep
P1_ECHO_TRACK  := frac_echo_1k_gi4 frac_echo_2k_gi4 frac_echo_8k_gi4

.PHONY: p1-frac-echo $(addprefix p1-echo-chunk-,$(P1_ECHO_CHUNKS))

$(addprefix p1-echo-chunk-,$(P1_ECHO_CHUNKS)): p1-echo-chunk-%: $(P1_BUILD)/Vtb_p1_detect
	@d=$(P1_ECHO_DIR)/chunk$*; rm -rf $$d; \
	$(PYTHON) $(P1_DIR)/p1_echo.py gen $$d --chunk $* --chunks $(words $(P1_ECHO_CHUNKS)) && \
	$(P1_BUILD)/Vtb_p1_detect +dir=$$d +verilator+rand+reset+2 > $$d/sim.log 2>&1 && \
	! grep -q "assertion" $$d/sim.log && touch $$d/done || tail -5 $$d/sim.log

p1-frac-echo: $(addprefix p1-echo-chunk-,$(P1_ECHO_CHUNKS)) $(addprefix tb-run-,$(P1_ECHO_TRACK))
	@$(PYTHON) $(P1_DIR)/p1_echo.py report $(addprefix $(P1_ECHO_DIR)/chunk,$(P1_ECHO_CHUNKS)) \
	  --track $(addprefix $(LONG_CASES)/,$(P1_ECHO_TRACK))
