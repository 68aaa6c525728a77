# ============================================================================
# aw_unit.sdc : Clock and port budgets for one unit alone
# ============================================================================

# ---- Clock ----
# ASAP7 libraries are in picoseconds
set clock_period 2500
set clock_port   clk

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# ---- Port delays ----
# Most unit ports meet another unit rather than a pad. A signal that is
# launched by a register and passes a little logic in the sending unit
# arrives at about 30% of the period, and the receiving unit must leave the
# same share to the sender's output logic. The early input arrival of 50 ps
# is the clock-to-output time of the neighbour's register with no logic
# behind it. The early output requirement of 0 ps models a neighbour that
# registers the port at once, with no hold time beyond the uncertainty.
# Sub-blocks laid out alone (aw_qk_row, for example) take the same budgets,
# because their ports meet registers of the unit around them.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 2.0 [all_outputs]

# ---- Reset ----
# Inside the top, rst_n of a unit is the synchronized reset, launched by a
# register on clk, so its few data loads are timed like any input. Its
# asynchronous clear pins are not timed here, because the reset net is
# buffered only in layout.
set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
