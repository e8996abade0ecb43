# =============================================================================
# eq_demap.mk : equalizer and demapper unit test
# =============================================================================

EQ_DEMAP_DIR     := dv/eq_demap
EQ_DEMAP_BUILD   := $(BUILD)/eq_demap
EQ_DEMAP_CASES   := sweep adaptive defaults markers ideal rate reset stall walk fade bulk extreme frame_1k \
                    random1 random2 random3 random4 random5 random6 \
                    rot_qpsk rot_16qam rot_64qam rot_256qam rot_fade rot_marker rot_rate \
                    rot_random rot_reset rot_short rot_join rot_join_walk rot_cell_form sign_256qam \
                    miso_pairs miso_fade miso_marker miso_rotated miso_rate \
                    zero_h default_zf marker_noise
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

# Each run is a target of its own and leaves a result file, so the runs go in
# parallel and every one is counted even when an earlier one failed.
EQ_DEMAP_RUNS := recip $(EQ_DEMAP_CASES)

.PHONY: $(addprefix eq_demap-run-,$(EQ_DEMAP_RUNS))

eq_demap-run-recip: $(EQ_DEMAP_BUILD)/recip/Vtb_recip
	@rm -f $(EQ_DEMAP_BUILD)/recip/result
	@if $(EQ_DEMAP_BUILD)/recip/Vtb_recip > $(EQ_DEMAP_BUILD)/recip/sim.log 2>&1; then \
	  grep '^tb_recip' $(EQ_DEMAP_BUILD)/recip/sim.log; echo PASS > $(EQ_DEMAP_BUILD)/recip/result; \
	else tail -12 $(EQ_DEMAP_BUILD)/recip/sim.log; echo "recip: FAIL"; \
	  echo FAIL > $(EQ_DEMAP_BUILD)/recip/result; fi

$(addprefix eq_demap-run-,$(EQ_DEMAP_CASES)): eq_demap-run-%: $(EQ_DEMAP_BUILD)/Vtb_eq_demap
	@d=$(EQ_DEMAP_BUILD)/$*; rm -f $$d/result; \
	if ! $(PYTHON) $(EQ_DEMAP_DIR)/eq_ref.py gen $$d --case $*; then \
	  echo "$*: FAIL (generation)"; mkdir -p $$d; echo FAIL > $$d/result; \
	elif $(EQ_DEMAP_BUILD)/Vtb_eq_demap +dir=$$d +verilator+rand+reset+2 \
	       > $$d/sim.log 2>&1 && $(PYTHON) $(EQ_DEMAP_DIR)/eq_ref.py check $$d; then \
	  echo PASS > $$d/result; \
	else tail -5 $$d/sim.log; echo "$*: FAIL"; echo FAIL > $$d/result; fi

test-eq_demap: $(addprefix eq_demap-run-,$(EQ_DEMAP_RUNS))
	@fails=0; \
	for r in $(EQ_DEMAP_RUNS); do \
	  [ "$$(cat $(EQ_DEMAP_BUILD)/$$r/result 2>/dev/null)" = PASS ] || fails=$$((fails + 1)); \
	done; \
	echo "test-eq_demap: $$fails of $(words $(EQ_DEMAP_RUNS)) runs failed"; \
	test $$fails -eq 0
