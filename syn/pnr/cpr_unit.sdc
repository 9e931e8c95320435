# ============================================================================
# cpr_unit.sdc  Timing constraints of one unit in layout
# ============================================================================
# Times in ps, loads in fF (units of the ASAP7 standard-cell libraries).

# ============================================================================
# Clock
# ============================================================================
set clock_name      core_clk
set clock_period    2220
set input_max       [expr {0.30 * $clock_period}]
set input_min       0
set output_max      [expr {0.30 * $clock_period}]
set output_min      0
set port_drive_cell BUFx2_ASAP7_75t_R
set port_drive_pin  Y
set port_load       4.0

create_clock -name $clock_name -period $clock_period [get_ports i_clk]

# ============================================================================
# Ports
# ============================================================================
# The maximum delays are the budget of the chip's ports, so a path that
# crosses two units is timed whole only by make synth. The minimum delays
# are zero, as if the register behind an input had no clock latency and no
# clock-to-output time, which is the tighter hold check.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock $clock_name $data_inputs
set_input_delay  -min $input_min  -clock $clock_name $data_inputs
set_output_delay -max $output_max -clock $clock_name [all_outputs]
set_output_delay -min $output_min -clock $clock_name [all_outputs]

set_driving_cell -lib_cell $port_drive_cell -pin $port_drive_pin $data_inputs
set_load $port_load [all_outputs]

# ============================================================================
# Design rules
# ============================================================================
set_max_transition 320 [current_design]
