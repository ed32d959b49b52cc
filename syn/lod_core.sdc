# Lodi-DBT core constraints: one 400 MHz clock, times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# The AXI interconnect and the SoC registers both sides of every port, so a
# port gets 40 % of the period outside the core at most and nothing at least.
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max [expr {0.4 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
