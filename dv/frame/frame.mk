# =============================================================================
# frame.mk : frame controller unit testbench
# =============================================================================

FRAME_BUILDS  := large small
FRAME_RTL     := rtl/common/zb_pkg.sv rtl/common/zb_rst_sync.sv \
                 rtl/frame_ctrl/zb_frame_regs_pkg.sv rtl/frame_ctrl/zb_frame_log2_table.sv \
                 rtl/frame_ctrl/zb_frame_apb.sv rtl/frame_ctrl/zb_frame_bank.sv \
                 rtl/frame_ctrl/zb_frame_tbl.sv rtl/frame_ctrl/zb_frame_p1_check.sv \
                 rtl/frame_ctrl/zb_frame_grid.sv rtl/frame_ctrl/zb_frame_plan.sv \
                 rtl/frame_ctrl/zb_frame_fsm.sv \
                 rtl/frame_ctrl/zb_frame_mer.sv rtl/frame_ctrl/zb_frame_cnt.sv \
                 rtl/frame_ctrl/zb_frame_irq.sv rtl/frame_ctrl/zb_frame_ctrl.sv
FRAME_TB      := dv/frame/tb_frame_apb_if.sv dv/frame/tb_frame_pkg.sv dv/frame/tb_frame.sv
FRAME_VFLAGS  := --binary --timing --assert --top-module tb_frame --timescale 1ns/1ps \
                 --x-initial unique --x-assign unique \
                 +incdir+rtl/common \
                 $(VL_OPT_NONE) $(VL_BUILD_FLAGS)

.PHONY: test-frame

$(BUILD)/frame/%/Vtb_frame: $(FRAME_RTL) $(FRAME_TB) rtl/common/zb_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(FRAME_VFLAGS) $(if $(filter small,$*),+define+ZB_SMALL) -Mdir $(@D) \
	  $(FRAME_RTL) $(FRAME_TB) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

.PHONY: $(addprefix frame-run-,$(FRAME_BUILDS))

test-frame: $(addprefix frame-run-,$(FRAME_BUILDS))

$(addprefix frame-run-,$(FRAME_BUILDS)): frame-run-%: $(BUILD)/frame/%/Vtb_frame
	@$< +header=sw/zb_ofdm_regs.h +verilator+rand+reset+2 > $(<D)/run.log 2>&1; code=$$?; \
	grep -E 'FAIL|Assertion' $(<D)/run.log | head -40; \
	grep -q '^TB RESULT: PASS' $(<D)/run.log && [ $$code -eq 0 ] \
	  || { echo "FAIL  frame_$*"; exit 1; }; \
	echo "PASS  frame_$*"
