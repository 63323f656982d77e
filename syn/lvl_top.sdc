# Core clock: 400 MHz. Times in picoseconds, the unit of the cell libraries.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# The core drives every input from a flop and samples every output into one.
set in_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 250 $in_ports
set_input_delay -clock clk -min 50 $in_ports
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
