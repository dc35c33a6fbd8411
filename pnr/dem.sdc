# Dharan-EM layout constraints (times in ps, the unit of the PDK's libraries)

# One clock at 450 MHz (2.22 ns)
create_clock -name clk -period 2220 [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Inputs: the sending flop's clock-to-output and the route to our pins take a
# third of the cycle
set_input_delay -clock clk -max 740 $data_inputs
# Fastest clock-to-output of a sending flop at the fast corner (about 34 ps),
# with no wire
set_input_delay -clock clk -min 30 $data_inputs

# Outputs: the route to the receiving block and its flop's setup take a third
# of the cycle
set_output_delay -clock clk -max 740 $data_outputs
# The receiving flop's hold time at the fast corner is close to zero
set_output_delay -clock clk -min 0 $data_outputs

# rst_n asserts asynchronously and is released through the two-stage
# synchronizer, so its pin has no timed path
set_false_path -from [get_ports rst_n]

# Until placement the synchronized reset is one unbuffered net that reaches
# some 1,400 clear pins (1,250 in the stateful stage) and a few data pins, so
# only paths from other registers and ports are timed. The step before the
# clock tree (reset_timing.tcl) takes this exception back once the resizer
# has buffered that net. The synchronizer's output register is found among
# the registers by name, because synthesis adds a suffix to it and the flow
# names tie cells after it.
set reset_register {}
foreach cell [all_registers -cells] {
  if {[string match {u_reset_sync[./]sync_second*} [get_full_name $cell]]} {
    lappend reset_register $cell
  }
}
if {[llength $reset_register] != 1} {
  error "dem.sdc: expected one reset synchronizer output register, found [llength $reset_register]"
}
set_false_path -from $reset_register
