# 600 MHz, times in ps
set clock_period 1667

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# PORT BUDGETS
# Every port is taken to meet a register on the other side, with 30% of the
# cycle spent outside the block and a minimum of 50 ps for hold.
set port_max [expr {0.3 * $clock_period}]
set port_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay  -clock i_clk -max $port_max $data_inputs
set_input_delay  -clock i_clk -min $port_min $data_inputs
set_output_delay -clock i_clk -max $port_max [all_outputs]
set_output_delay -clock i_clk -min $port_min [all_outputs]

# RESET
# The synchronous reset fans out unbuffered until placement builds its tree,
# so it is only timed once ILC_TIME_RESET is set by the layout flow.
set_input_delay -clock i_clk -max $port_max [get_ports i_rst_n]
set_input_delay -clock i_clk -min $port_min [get_ports i_rst_n]
if {![info exists ::env(ILC_TIME_RESET)] || !$::env(ILC_TIME_RESET)} {
  set_false_path -from [get_ports i_rst_n]
}
