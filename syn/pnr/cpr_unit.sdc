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
# CLK to QN fall of DFFHQNx1_ASAP7_75t_R, FF corner (SEQ_RVT_FF_nldm_220123),
# 32.2 ps at 5 ps clock slew and 0.72 fF, rounded down
set input_min       32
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
# crosses two units is timed whole only by make synth. An input is taken to
# come from a register of a neighbouring unit, so its minimum delay is the
# fast-corner clock-to-output time of the smallest flop, with no clock skew
# and no wire delay. Chip ports that reach a unit directly (APB, AXI, sync,
# stop) have no such register, and their hold is checked at zero only in the
# top-level layout. The minimum output delay stays zero.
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
