# ============================================================================
# aw_unit.sdc : Clock and port budgets for one unit alone
# ============================================================================

# ---- Clocks ----
# ASAP7 libraries are in picoseconds
set clock_period 2500
set clock_port   clk

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port delays are referenced to a virtual clock that stands for the
# registers of the neighbouring units. The router gives it the arrival of
# this unit's own clock tree as source latency, because the neighbours sit
# on the same tree. With an ideal port clock instead, every input would be
# padded for hold by the whole insertion delay.
create_clock -name clk_ports -period $clock_period

set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold  20 [get_clocks {clk clk_ports}]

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

set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

set_load 2.0 [all_outputs]

# ---- Reset ----
# rst_n of a unit is the synchronized reset, launched by a register on clk,
# so it takes the port budget above. Recovery and removal are timed from it
# to every asynchronous clear and set pin, with the reset buffers of each
# step.
