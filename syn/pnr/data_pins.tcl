# ============================================================================
# data_pins.tcl  Untime the reset input before placement
# ============================================================================
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  unset_input_delay -clock [all_clocks] $reset_ports
}
