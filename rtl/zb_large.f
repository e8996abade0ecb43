+incdir+rtl/common
rtl/common/zb_pkg.sv
rtl/pilot_track/zb_pilot_track_pkg.sv
rtl/common/zb_rst_sync.sv
rtl/common/zb_fifo.sv
rtl/common/zb_ram_sp.sv
rtl/common/zb_ram_2p.sv
rtl/common/zb_cordic_vec.sv
rtl/common/zb_cordic_rot.sv
rtl/input_cond/zb_input_cond.sv
rtl/fft/zb_fft_pkg.sv
rtl/fft/zb_fft_twiddle_rom.sv
rtl/fft/zb_fft_twiddle.sv
rtl/fft/zb_fft_addr.sv
rtl/fft/zb_fft_bfly.sv
rtl/fft/zb_fft_collect.sv
rtl/fft/zb_fft_compute.sv
rtl/fft/zb_fft_unload.sv
rtl/fft/zb_fft.sv
rtl/p1_detect/zb_p1_tables.sv
rtl/p1_detect/zb_p1_history.sv
rtl/p1_detect/zb_p1_corr.sv
rtl/p1_detect/zb_p1_peak.sv
rtl/p1_detect/zb_p1_aux.sv
rtl/p1_detect/zb_p1_int_search.sv
rtl/p1_detect/zb_p1_decode.sv
rtl/p1_detect/zb_p1_detect.sv
rtl/window_ctrl/zb_guard_pkg.sv
rtl/window_ctrl/zb_guard_cordic.sv
rtl/window_ctrl/zb_guard_track_eval.sv
rtl/window_ctrl/zb_guard_place.sv
rtl/window_ctrl/zb_guard_prefix.sv
rtl/window_ctrl/zb_guard_metric.sv
rtl/window_ctrl/zb_guard_pipe.sv
rtl/window_ctrl/zb_guard_cand.sv
rtl/window_ctrl/zb_guard_track_win.sv
rtl/window_ctrl/zb_guard_corr.sv
rtl/window_ctrl/zb_symbol_timer.sv
rtl/window_ctrl/zb_window_delay.sv
rtl/window_ctrl/zb_delay_profile.sv
rtl/window_ctrl/zb_win_place.sv
rtl/window_ctrl/zb_window_ctrl.sv
rtl/pilot_track/zb_cp_sum.sv
rtl/pilot_track/zb_cpe_phase.sv
rtl/pilot_track/zb_loop_steer.sv
rtl/pilot_track/zb_track_loops.sv
rtl/pilot_track/zb_int_check.sv
rtl/pilot_track/zb_pilot_track.sv
rtl/common/zb_car_class.sv
rtl/chan_est/zb_ce_pkg.sv
rtl/chan_est/zb_ce_cell_store.sv
rtl/chan_est/zb_ce_writer.sv
rtl/chan_est/zb_ce_diff_sum.sv
rtl/chan_est/zb_ce_reader_ctrl.sv
rtl/chan_est/zb_ce_time_interp.sv
rtl/chan_est/zb_ce_taps.sv
rtl/chan_est/zb_ce_freq_interp.sv
rtl/chan_est/zb_ce_cell_out.sv
rtl/chan_est/zb_chan_est.sv
rtl/common/zb_recip.sv
rtl/eq_demap/zb_eq_pkg.sv
rtl/eq_demap/zb_eq_seg_walk.sv
rtl/eq_demap/zb_eq_derot.sv
rtl/eq_demap/zb_eq_mmse.sv
rtl/eq_demap/zb_eq_err_power.sv
rtl/eq_demap/zb_eq_demapper.sv
rtl/eq_demap/zb_eq_reserve_fifo.sv
rtl/eq_demap/zb_eq_qdelay.sv
rtl/eq_demap/zb_eq_rot_search.sv
rtl/eq_demap/zb_eq_demap.sv
rtl/frame_ctrl/zb_frame_regs_pkg.sv
rtl/frame_ctrl/zb_frame_log2_table.sv
rtl/frame_ctrl/zb_frame_apb.sv
rtl/frame_ctrl/zb_frame_bank.sv
rtl/frame_ctrl/zb_frame_tbl.sv
rtl/frame_ctrl/zb_frame_p1_check.sv
rtl/frame_ctrl/zb_frame_grid.sv
rtl/frame_ctrl/zb_frame_plan.sv
rtl/frame_ctrl/zb_frame_fsm.sv
rtl/frame_ctrl/zb_frame_mer.sv
rtl/frame_ctrl/zb_frame_cnt.sv
rtl/frame_ctrl/zb_frame_irq.sv
rtl/frame_ctrl/zb_frame_ctrl.sv
rtl/top/zb_out_stage.sv
rtl/top/zb_ofdm_top.sv
