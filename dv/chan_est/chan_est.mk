# =============================================================================
# chan_est.mk : channel estimator unit test
# =============================================================================

CHAN_EST_DIR   := $(BUILD)/chan_est
CHAN_EST_CASES := dy4_1k dy2_fc_1k dy16_marker_1k unseeded_1k dy2_2k dy4_4k_fc dy4_8k \
                  dy4_16k_ext dy2_32k_ext amplitude_1k miso_dx3_1k miso_dx6_1k miso_dx12_2k \
                  miso_dy16_1k miso_siso_1k miso_dx6_p2_1k miso_dx12_p2_1k drift_32k \
                  commit_1k centre_1k centre_2k_dx6 centre_4k_dx12 lone_1k
CHAN_EST_RTL   := rtl/common/zb_pkg.sv rtl/common/zb_fifo.sv rtl/common/zb_ram_sp.sv \
                  rtl/common/zb_ram_2p.sv rtl/common/zb_cordic_rot.sv \
                  rtl/common/zb_car_class.sv rtl/chan_est/zb_ce_pkg.sv \
                  rtl/chan_est/zb_ce_cell_store.sv rtl/chan_est/zb_ce_writer.sv \
                  rtl/chan_est/zb_ce_diff_sum.sv \
                  rtl/common/zb_recip.sv rtl/chan_est/zb_ce_reader_ctrl.sv \
                  rtl/chan_est/zb_ce_time_interp.sv rtl/chan_est/zb_ce_taps.sv \
                  rtl/chan_est/zb_ce_freq_interp.sv \
                  rtl/chan_est/zb_ce_cell_out.sv rtl/chan_est/zb_chan_est.sv
CHAN_EST_BIN   := $(CHAN_EST_DIR)/obj/Vzb_chan_est_tb

.PHONY: test-chan_est

$(CHAN_EST_BIN): $(CHAN_EST_RTL) dv/chan_est/zb_chan_est_tb.sv
	@mkdir -p $(CHAN_EST_DIR)/obj
	$(VERILATOR) --binary $(VL_BUILD_FLAGS) --timing --assert -O2 $(VL_OPT_FULL) \
	  --x-initial unique --x-assign unique +incdir+rtl/common \
	  --top-module zb_chan_est_tb --Mdir $(CHAN_EST_DIR)/obj \
	  $(CHAN_EST_RTL) dv/chan_est/zb_chan_est_tb.sv

# Each case is generated and run as a target of its own, and the directed runs
# below start once their case has been generated.
CHAN_EST_DIRECTED := $(addprefix chan_est-directed-,1 2 3 4 5 6 7 8 9 10)

.PHONY: $(addprefix chan_est-gen-,$(CHAN_EST_CASES)) $(addprefix chan_est-run-,$(CHAN_EST_CASES)) \
        $(CHAN_EST_DIRECTED)

$(addprefix chan_est-gen-,$(CHAN_EST_CASES)): chan_est-gen-%:
	$(PYTHON) dv/chan_est/chan_est_ref.py $* $(CHAN_EST_DIR)/cases/$*

$(addprefix chan_est-run-,$(CHAN_EST_CASES)): chan_est-run-%: $(CHAN_EST_BIN) chan_est-gen-%
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/$* +verilator+rand+reset+2 \
	  +verilator+seed+$$(( $$(echo $* | cksum | cut -d' ' -f1) % 1000 + 1 ))

chan_est-directed-1: $(CHAN_EST_BIN) chan_est-gen-dy4_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy4_1k +fd_pct=100 +ready_pct=100 +rate_max=400
chan_est-directed-2: $(CHAN_EST_BIN) chan_est-gen-dy4_8k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy4_8k +fd_pct=100 +ready_pct=100 +rate_max=400
chan_est-directed-3: $(CHAN_EST_BIN) chan_est-gen-dy2_fc_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy2_fc_1k +fd_pct=100 +ready_pct=15
chan_est-directed-4: $(CHAN_EST_BIN) chan_est-gen-dy4_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy4_1k +reset_at=2 +verilator+rand+reset+2
chan_est-directed-5: $(CHAN_EST_BIN) chan_est-gen-dy4_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy4_1k +reset_at=21000 +verilator+rand+reset+2
chan_est-directed-6: $(CHAN_EST_BIN) chan_est-gen-dy16_marker_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy16_marker_1k +reset_at=9000 +verilator+rand+reset+2
chan_est-directed-7: $(CHAN_EST_BIN) chan_est-gen-dy16_marker_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/dy16_marker_1k +late_bank +cpe_delay_max=4000
chan_est-directed-8: $(CHAN_EST_BIN) chan_est-gen-miso_dx12_2k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/miso_dx12_2k +fd_pct=100 +ready_pct=100 +rate_max=400
chan_est-directed-9: $(CHAN_EST_BIN) chan_est-gen-miso_dx6_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/miso_dx6_1k +reset_at=30000 +verilator+rand+reset+2
chan_est-directed-10: $(CHAN_EST_BIN) chan_est-gen-miso_dx6_p2_1k
	$(CHAN_EST_BIN) +case=$(CHAN_EST_DIR)/cases/miso_dx6_p2_1k +fd_pct=100 +ready_pct=100

test-chan_est: $(addprefix chan_est-run-,$(CHAN_EST_CASES)) $(CHAN_EST_DIRECTED)
