# 450 MHz, ASAP7 times in picoseconds
set clk_period 2222
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]

# a submodule run alone can have no reset port
set reset_ports [get_ports -quiet rst_n]
set data_inputs [all_inputs -no_clocks]
if {[llength $reset_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_ports]
}
# port delays are taken from the clock at a register of this unit, because the
# neighbouring units launch and capture on the same balanced tree; with the
# ideal clock edge a deep unit tree turns every port into a hold violation
set io_reference {}
set clock_pins [all_registers -edge_triggered -clock_pins]
if {[llength $clock_pins] > 0} {
  set io_reference [list -reference_pin [lindex $clock_pins 0]]
}
set_input_delay -max $io_max -clock clk {*}$io_reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$io_reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$io_reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$io_reference [all_outputs]

# the asynchronous reset is released through the synchronizer
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
