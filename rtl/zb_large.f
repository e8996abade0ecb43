+incdir+rtl/common
rtl/common/zb_pkg.sv
rtl/common/zb_rst_sync.sv
rtl/common/zb_fifo.sv
rtl/common/zb_ram_sp.sv
rtl/common/zb_ram_2p.sv
rtl/common/zb_cordic_vec.sv
rtl/common/zb_cordic_rot.sv
rtl/input_cond/zb_input_cond.sv
rtl/p1_detect/zb_p1_detect.sv
rtl/window_ctrl/zb_window_ctrl.sv
rtl/fft/zb_fft.sv
rtl/pilot_track/zb_pilot_track.sv
rtl/chan_est/zb_chan_est.sv
rtl/eq_demap/zb_eq_demap.sv
rtl/frame_ctrl/zb_frame_ctrl.sv
rtl/top/zb_out_stage.sv
rtl/top/zb_ofdm_top.sv
