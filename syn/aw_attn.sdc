# ============================================================================
# aw_attn.sdc : Clock, port delays and reset exception
# ============================================================================

# ---- Clock ----
# ASAP7 libraries are in picoseconds
set clock_period 2500
set clock_port   clk

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# ---- Port delays ----
set input_max  [expr {0.20 * $clock_period}]
set input_min  50
set output_max [expr {0.20 * $clock_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 2.0 [all_outputs]

# ---- Reset ----
# rst_n reaches only the asynchronous clears of the reset synchronizer, so
# its paths are false. The release from the synchronizer's second flop is
# timed here for recovery at every asynchronous pin, on the unbuffered net.
# Its removal, and its recovery through the buffered net, are timed only in
# the unit layouts, against the rst_n budget of the unit constraints.
set_false_path -from [get_ports rst_n]
