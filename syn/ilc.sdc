# 600 MHz, times in ps
set clock_period 1667

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# Every port is taken to meet a register on the other side, with 30% of the
# cycle spent outside the block and a minimum of 50 ps for hold.
set port_max [expr {0.3 * $clock_period}]
set port_min 50

# PORT CLOCK
# Inside the chip the registers beyond the ports sit on the same balanced
# tree as the block's own, so port delays count from the clock at one of the
# block's flops. Before clock tree synthesis that pin sees the ideal edge.
# Once the tree is built it carries the block's insertion delay (about 400 ps
# in the larger blocks), which would otherwise call for hold buffers on every
# input and cost setup.
set port_reference {}
if {![catch {get_cells -hierarchical -filter "ref_name =~ DFFHQN*"} flops]
    && [llength $flops] > 0} {
  set port_reference [list -reference_pin \
    [get_pins [get_full_name [lindex $flops 0]]/CLK]]
}

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay  -clock i_clk -max $port_max {*}$port_reference $data_inputs
set_input_delay  -clock i_clk -min $port_min {*}$port_reference $data_inputs
set_output_delay -clock i_clk -max $port_max {*}$port_reference [all_outputs]
set_output_delay -clock i_clk -min $port_min {*}$port_reference [all_outputs]

# RESET
# The synchronous reset fans out unbuffered until placement builds its tree,
# so it is a false path in synthesis and the floorplan. The time_reset.tcl
# hooks of the layout lift it at each step from placement on. A timing run
# that reads this file on its own must lift it too once the reset is buffered,
# with unset_path_exceptions -from [get_ports i_rst_n].
set_input_delay -clock i_clk -max $port_max {*}$port_reference [get_ports i_rst_n]
set_input_delay -clock i_clk -min $port_min {*}$port_reference [get_ports i_rst_n]
set_false_path -from [get_ports i_rst_n]
