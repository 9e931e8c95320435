# ============================================================================
# all_pins.tcl  Time every input again from the clock tree on
# ============================================================================
# The constraints as synthesis passed them, before data_pins.tcl
read_sdc [file join $::env(RESULTS_DIR) 1_synth.sdc]
