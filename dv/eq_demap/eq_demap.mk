# =============================================================================
# eq_demap.mk : equalizer and demapper unit test
# =============================================================================

EQ_DEMAP_DIR     := dv/eq_demap
EQ_DEMAP_BUILD   := $(BUILD)/eq_demap
EQ_DEMAP_CASES   := sweep adaptive defaults markers ideal rate reset stall walk fade bulk extreme frame_1k \
                    random1 random2 random3 random4 random5 random6 \
                    rot_qpsk rot_16qam rot_64qam rot_256qam rot_fade rot_marker rot_rate \
                    rot_random rot_reset rot_short sign_256qam \
                    miso_pairs miso_fade miso_marker miso_rotated miso_rate
EQ_DEMAP_RTL     := rtl/common/zb_pkg.sv rtl/common/zb_fifo.sv \
                    rtl/common/zb_recip.sv rtl/eq_demap/zb_eq_pkg.sv \
                    rtl/eq_demap/zb_eq_seg_walk.sv rtl/eq_demap/zb_eq_derot.sv \
                    rtl/eq_demap/zb_eq_mmse.sv rtl/eq_demap/zb_eq_err_power.sv \
                    rtl/eq_demap/zb_eq_demapper.sv rtl/eq_demap/zb_eq_reserve_fifo.sv \
                    rtl/eq_demap/zb_eq_qdelay.sv rtl/eq_demap/zb_eq_rot_search.sv \
                    rtl/eq_demap/zb_eq_demap.sv
EQ_DEMAP_VFLAGS  := --binary --timing --assert -Wall --top-module tb_eq_demap \
                    --x-initial unique --x-assign unique --timescale 1ns/1ps -O2 $(VL_OPT_FULL) \
                    $(VL_BUILD_FLAGS) \
                    +incdir+rtl/common

.PHONY: test-eq_demap

$(EQ_DEMAP_BUILD)/Vtb_eq_demap: $(EQ_DEMAP_RTL) $(EQ_DEMAP_DIR)/tb_eq_demap.sv \
                                $(EQ_DEMAP_DIR)/eq_demap.vlt rtl/common/zb_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(EQ_DEMAP_VFLAGS) -Mdir $(@D) $(EQ_DEMAP_DIR)/eq_demap.vlt $(EQ_DEMAP_RTL) \
	  $(EQ_DEMAP_DIR)/tb_eq_demap.sv > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(EQ_DEMAP_BUILD)/recip/Vtb_recip: rtl/common/zb_recip.sv $(EQ_DEMAP_DIR)/tb_recip.sv \
                                  $(EQ_DEMAP_DIR)/eq_demap.vlt rtl/common/zb_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(subst tb_eq_demap,tb_recip,$(EQ_DEMAP_VFLAGS)) -Mdir $(@D) \
	  $(EQ_DEMAP_DIR)/eq_demap.vlt rtl/common/zb_recip.sv $(EQ_DEMAP_DIR)/tb_recip.sv \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-eq_demap: $(EQ_DEMAP_BUILD)/Vtb_eq_demap $(EQ_DEMAP_BUILD)/recip/Vtb_recip
	@fails=0; \
	if $(EQ_DEMAP_BUILD)/recip/Vtb_recip > $(EQ_DEMAP_BUILD)/recip/sim.log 2>&1; then \
	  grep '^tb_recip' $(EQ_DEMAP_BUILD)/recip/sim.log; \
	else tail -12 $(EQ_DEMAP_BUILD)/recip/sim.log; echo "recip: FAIL"; fails=1; fi; \
	for c in $(EQ_DEMAP_CASES); do \
	  d=$(EQ_DEMAP_BUILD)/$$c; \
	  $(PYTHON) $(EQ_DEMAP_DIR)/eq_ref.py gen $$d --case $$c || exit 1; \
	  if $(EQ_DEMAP_BUILD)/Vtb_eq_demap +dir=$$d +verilator+rand+reset+2 \
	       > $$d/sim.log 2>&1 && $(PYTHON) $(EQ_DEMAP_DIR)/eq_ref.py check $$d; then :; \
	  else tail -5 $$d/sim.log; echo "$$c: FAIL"; fails=$$((fails + 1)); fi; \
	done; \
	echo "test-eq_demap: $$fails of $(words recip $(EQ_DEMAP_CASES)) runs failed"; \
	test $$fails -eq 0

