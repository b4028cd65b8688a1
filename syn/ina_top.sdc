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
set inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load $port_load [all_outputs]

# Reset
# A top takes rst_n asynchronously into the two registers of its reset
# synchronizer, so those paths are cut. Every other register is reset from the
# synchronizer's output, a register on clk. A unit run as its own top has no
# synchronizer and times rst_n from the port delays. Its removal check is then
# stricter than in the top, because the 50 ps minimum counts from the ideal
# clock edge while the synchronizer launches behind the clock tree.
set reset_port [get_ports rst_n]
set reset_sync_cells [get_cells -quiet -hierarchical u_reset_sync*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_port -to $reset_sync_cells
}

# Until placement buffers it, the reset is one net to every register, so its
# recovery and removal checks would only measure that missing tree. We cut
# them here, and the layout restores them once the net is buffered
# (reset_timing.tcl).
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
