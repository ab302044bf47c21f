# 450 MHz, ASAP7 times in picoseconds and capacitances in femtofarads
set clk_period 2222
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]

# Only the top has the raw asynchronous reset, which is released through nsy_rst_sync.
# A unit's rst_n comes from the second flop of that synchronizer, so it is timed
# like any register output, and its recovery and removal checks are reported.
set design_name [current_design]
set raw_reset_ports {}
set reset_ports [get_ports -quiet rst_n]
set data_inputs [all_inputs -no_clocks]
if {$design_name eq "nsy_top" && [llength $reset_ports] > 0} {
  set raw_reset_ports $reset_ports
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
set register_inputs {}
set budget_inputs {}
foreach port $data_inputs {
  if {[get_name $port] eq "rst_n"} {
    lappend register_inputs $port
  } else {
    lappend budget_inputs $port
  }
}
if {[llength $budget_inputs] > 0} {
  set_input_delay -max $io_max -clock clk {*}$io_reference $budget_inputs
  set_input_delay -min $io_min -clock clk {*}$io_reference $budget_inputs
}

# the synchronized reset leaves its register straight onto the wire, so its
# external delay is a library register's clock-to-output time (about 84 ps at the
# slow corner); the driving cell adds only the drive into the load
set register_out_max 90
if {[llength $register_inputs] > 0} {
  set_input_delay -max $register_out_max -clock clk {*}$io_reference $register_inputs
  set_input_delay -min $io_min -clock clk {*}$io_reference $register_inputs
}
set_output_delay -max $io_max -clock clk {*}$io_reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$io_reference [all_outputs]

# every input is driven by a register output of the library, and every output
# drives four inverter inputs (1.1 fF each at the slow corner) plus 2 fF of wire
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN [all_inputs -no_clocks]
set_load 6.4 [all_outputs]

if {[llength $raw_reset_ports] > 0} {
  set_false_path -from $raw_reset_ports
}
