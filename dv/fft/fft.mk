# =============================================================================
# fft.mk : FFT unit testbench
# =============================================================================

FFT_TB_DIR       := dv/fft
FFT_BUILD        := $(BUILD)/fft
FFT_SOURCES      := rtl/common/zb_pkg.sv rtl/common/zb_fifo.sv rtl/common/zb_ram_sp.sv \
                    rtl/common/zb_cordic_rot.sv rtl/fft/zb_fft_pkg.sv \
                    rtl/fft/zb_fft_twiddle_rom.sv rtl/fft/zb_fft_twiddle.sv \
                    rtl/fft/zb_fft_addr.sv rtl/fft/zb_fft_bfly.sv rtl/fft/zb_fft_collect.sv \
                    rtl/fft/zb_fft_compute.sv rtl/fft/zb_fft_unload.sv rtl/fft/zb_fft.sv \
                    $(FFT_TB_DIR)/zb_fft_tb.sv
FFT_VFLAGS       := --binary --timing --assert \
                    --x-initial unique --x-assign unique --timescale 1ns/100fs \
                    $(VL_OPT_FULL) $(VL_BUILD_FLAGS) +incdir+rtl/common
FFT_PARTS        := rtl/common/zb_pkg.sv rtl/fft/zb_fft_pkg.sv rtl/fft/zb_fft_twiddle_rom.sv \
                    rtl/fft/zb_fft_twiddle.sv rtl/fft/zb_fft_addr.sv rtl/fft/zb_fft_bfly.sv \
                    $(FFT_TB_DIR)/zb_fft_parts_tb.sv
FFT_CASES        := sizes b2b b2b_max hold_drop overflow reset random
FFT_BUILDS       := large small
FFT_LOG2_large   := 15
FFT_LOG2_small   := 14
FFT_DEFINE_small := +define+ZB_SMALL

.PHONY: test-fft

test-fft: $(FFT_BUILD)/parts/pass \
          $(foreach b,$(FFT_BUILDS),$(foreach c,$(FFT_CASES),$(FFT_BUILD)/$(b)_$(c)/pass))

$(FFT_BUILD)/obj_%/Vzb_fft_tb: $(FFT_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(FFT_VFLAGS) --top-module zb_fft_tb $(FFT_DEFINE_$*) -Mdir $(@D) $(FFT_SOURCES)

# shared modules at 1K, as the aux transform uses them
$(FFT_BUILD)/obj_parts/Vzb_fft_parts_tb: $(FFT_PARTS)
	@mkdir -p $(@D)
	$(VERILATOR) $(FFT_VFLAGS) --top-module zb_fft_parts_tb -Mdir $(@D) $(FFT_PARTS)

$(FFT_BUILD)/parts/pass: $(FFT_BUILD)/obj_parts/Vzb_fft_parts_tb $(FFT_TB_DIR)/fft_parts_check.py
	@rm -f $@
	@mkdir -p $(@D)
	$< +case=$(@D) > $(@D)/sim.log 2>&1 || (tail -20 $(@D)/sim.log; false)
	$(PYTHON) $(FFT_TB_DIR)/fft_parts_check.py $(@D)
	@touch $@

# one case: stimulus, simulation, then the model and numpy checks
define FFT_CASE_RULE
$(FFT_BUILD)/$(1)_$(2)/pass: $(FFT_BUILD)/obj_$(1)/Vzb_fft_tb $(FFT_TB_DIR)/fft_case.py \
                             $(FFT_TB_DIR)/fft_check.py
	@rm -f $$@
	@mkdir -p $$(@D)
	$(PYTHON) $(FFT_TB_DIR)/fft_case.py $(2) $$(@D) --log2-max $(FFT_LOG2_$(1))
	$$< +case=$$(@D) +verilator+rand+reset+2 > $$(@D)/sim.log 2>&1 || (tail -20 $$(@D)/sim.log; false)
	$(PYTHON) $(FFT_TB_DIR)/fft_check.py $$(@D) > $$(@D)/check.log; \
	  status=$$$$?; cat $$(@D)/check.log; exit $$$$status
	@touch $$@
endef

$(foreach b,$(FFT_BUILDS),$(foreach c,$(FFT_CASES),$(eval $(call FFT_CASE_RULE,$(b),$(c)))))
