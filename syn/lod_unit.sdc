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

# Port delays are taken from the clock at one of our own flops rather than
# the ideal edge, because the neighbour's flop hangs on the same balanced
# tree, and the clock uncertainty covers the skew between the two trees.
# From the ideal edge a unit with a deep tree (the load/store unit's reaches
# its flops over 600 ps late at WC) would lose its whole latency on every
# output. For hold the neighbour may launch or capture at the edge with no
# wire between, so the minimum delays are 0. Before the clock tree is built
# the reference and the ideal edge are the same.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set clock_reference [lindex [all_registers -clock_pins] 0]
set_input_delay -clock clk -max $unit_budget -reference_pin $clock_reference $data_inputs
set_input_delay -clock clk -min 0 -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max $unit_budget -reference_pin $clock_reference [all_outputs]
set_output_delay -clock clk -min 0 -reference_pin $clock_reference [all_outputs]

foreach pattern $core_port_patterns {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -clock clk -max $core_budget -reference_pin $clock_reference $port
    } else {
      set_output_delay -clock clk -max $core_budget -reference_pin $clock_reference $port
    }
  }
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
