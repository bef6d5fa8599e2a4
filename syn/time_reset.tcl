# Time the reset input from placement on
unset_path_exceptions -from [get_ports i_rst_n]
