# =============================================================================
# lzp.sdc : clock and port constraints, 384 MHz
# =============================================================================

set clk_period     2604
set port_max_share 0.30
set port_min_delay 20
set port_drive     BUFx2_ASAP7_75t_R
set port_load      4.0

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays count from the clock edge at the port in synthesis. The layout
# constraints add options in port_options that count them from the clock's
# arrival at a register of the unit.
if {![info exists port_options]} {
  set port_options {}
}

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -clock clk {*}$port_options -max [expr {$port_max_share * $clk_period}] $data_inputs
set_input_delay  -clock clk {*}$port_options -min $port_min_delay                          $data_inputs
set_output_delay -clock clk {*}$port_options -max [expr {$port_max_share * $clk_period}] [all_outputs]
set_output_delay -clock clk {*}$port_options -min $port_min_delay                          [all_outputs]

# reset
set reset_port [get_ports rst_ni]
set_input_delay  -clock clk {*}$port_options -max [expr {$port_max_share * $clk_period}] $reset_port
set_input_delay  -clock clk {*}$port_options -min $port_min_delay                          $reset_port

# Every input but the clock is driven by a small buffer of the integrator,
# and every output drives 4 fF, about 20 um of wire and one cell input.
set_driving_cell -lib_cell $port_drive -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load $port_load [all_outputs]

# The reset is asserted asynchronously and released synchronously by the
# integrator. Its tree is only built in layout, so before placement its
# recovery and removal are left out. The layout constraints set reset_timed
# to time them once the tree is buffered.
if {![info exists reset_timed]} {
  set_false_path -from $reset_port
}
