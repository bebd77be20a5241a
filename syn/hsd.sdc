# times in ps, the unit of the ASAP7 standard-cell library

set clock_period 1876
set clock_port i_clk
set reset_port i_rst_n

# external budget of every data port
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min [expr {0.05 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# The reset port gets no delay, so it is not timed before placement. The reset
# is distributed unbuffered until the layout builds its tree, and its paths to
# the TREADYs and TVALID are by design.
set data_inputs [all_inputs]
foreach port [get_ports [list $clock_port $reset_port]] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}

set_input_delay -clock core_clock -max $port_delay_max $data_inputs
set_input_delay -clock core_clock -min $port_delay_min $data_inputs
set_output_delay -clock core_clock -max $port_delay_max [all_outputs]
set_output_delay -clock core_clock -min $port_delay_min [all_outputs]
