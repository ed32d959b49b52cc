# Constraints for one unit synthesized alone, times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# A port between two units gets 20 % of the period on the far side: the
# neighbour's flop and the wire on an input, the wire and the neighbour's
# setup on an output. Both sides are timed together in the full core.
set unit_budget [expr {0.2 * $clock_period}]

# Ports that leave the core keep the budget of the core constraints
set core_budget [expr {0.4 * $clock_period}]
set core_port_patterns {axi_* boot_address* hart_id* time_value* m_external_irq s_external_irq m_software_irq}

# For hold, a neighbour's flop may launch or capture at the clock edge with
# no wire delay between, so the minimum delays are 0. Its clock comes from
# the same tree as ours, so they are taken from the clock at one of our own
# flops rather than the ideal edge, and the clock uncertainty covers the skew
# between the two. Before the clock tree is built the two are the same.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $unit_budget $data_inputs
set clock_reference [lindex [all_registers -clock_pins] 0]
set_input_delay -clock clk -min 0 -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max $unit_budget [all_outputs]
set_output_delay -clock clk -min 0 -reference_pin $clock_reference [all_outputs]

foreach pattern $core_port_patterns {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -clock clk -max $core_budget $port
    } else {
      set_output_delay -clock clk -max $core_budget $port
    }
  }
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
