# CLOCK
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# PORT DELAYS
# A unit alone is timed as if every port met a register on the other side, so
# a path that crosses a unit boundary is timed here only over its own part.
# make synth times such paths whole.
set_input_delay -clock core_clock 0 [all_inputs -no_clocks]
set_output_delay -clock core_clock 0 [all_outputs]

# RESET
set_false_path -from [get_ports rst_i]
