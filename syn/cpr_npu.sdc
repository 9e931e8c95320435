# ============================================================================
# cpr_npu.sdc  Timing constraints of the NPU top level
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
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -max $input_max  -clock $clock_name $data_inputs
set_input_delay  -min $input_min  -clock $clock_name $data_inputs
set_output_delay -max $output_max -clock $clock_name [all_outputs]
set_output_delay -min $output_min -clock $clock_name [all_outputs]

set_driving_cell -lib_cell $port_drive_cell -pin $port_drive_pin $data_inputs
set_load $port_load [all_outputs]

# ============================================================================
# Reset
# ============================================================================
# i_rst_n is a synchronous reset and is timed as a data input, with the same
# port delays as the other inputs. The reset net is buffered in layout, so its
# delay before placement is an estimate.

# ============================================================================
# Design rules
# ============================================================================
# The slew limit of the standard-cell libraries, set on the design so that
# synthesis buffers high fan-out nets as layout repair will.
set_max_transition 320 [current_design]
