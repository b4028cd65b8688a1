# Timing constraints of the reduction engine and of its units run as tops

# The ASAP7 libraries count time in picoseconds and capacitance in femtofarads,
# so 2500 is the 2.5 ns period of the 400 MHz clock.
set clock_period 2500
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min 50
set port_load 2.0

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Ports
# The reset port gets delays too, so that no port is left unconstrained, but
# its paths are cut below.
set reset_port [get_ports rst_n]
set inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load $port_load [all_outputs]

# Reset
# rst_n is asserted asynchronously and released through the two-flop reset
# synchronizer, so no path from the port is timed. A unit synthesized as its
# own top takes rst_n straight to its registers and is not timed there either.
set_false_path -from $reset_port

# The synchronized reset reaches every register as one unbuffered net until
# placement builds its buffer tree, so its recovery and removal checks would
# only measure that missing tree. We cut them here and the layout restores
# them after placement (syn/reset_timing.tcl).
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
