# Constraints for one unit synthesized alone
#
# Times are in picoseconds. Every port but the clock gets 500 ps of input or
# output delay, which stands in for the logic around the unit.

set core_period 2778

create_clock -name clk -period $core_period [get_ports clk]
set_clock_uncertainty 50 [all_clocks]

set_input_delay -clock clk -max 500 [all_inputs]
set_input_delay -clock clk -min 50 [all_inputs]
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
