# Restores reset recovery and removal timing once placement has buffered the reset net

source [file join [file dirname [info script]] reset_pins.tcl]
restore_reset_timing
