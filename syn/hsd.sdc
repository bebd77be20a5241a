# times in ps, the unit of the ASAP7 standard-cell library

set clock_period 1876
set clock_port i_clk

# external budget of every port
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min [expr {0.05 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# The reset port is timed like the data ports. Its paths to the TREADYs and
# TVALID are by design.
set inputs [list]
foreach port [all_inputs] {
  if {[get_full_name $port] ne $clock_port} {
    lappend inputs $port
  }
}

set_input_delay -clock core_clock -max $port_delay_max $inputs
set_input_delay -clock core_clock -min $port_delay_min $inputs
set_output_delay -clock core_clock -max $port_delay_max [all_outputs]
set_output_delay -clock core_clock -min $port_delay_min [all_outputs]
