# =============================================================================
# zb_ofdm.sdc : 64 MHz clock and port delays
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period      15.625
set clk_port        [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_transition  0.15 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set in_delay_max    [expr {0.20 * $clk_period}]
set in_delay_min    0.50
set out_delay_max   [expr {0.20 * $clk_period}]
set out_delay_min   0.50
set port_load       0.010

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load $port_load [all_outputs]
