current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The host core registers its side of every port and leaves 40 percent of the
# cycle to its own wiring and logic in each direction.
set_input_delay -clock core_clock -max [expr 0.4 * $clk_period] [all_inputs -no_clocks]
set_input_delay -clock core_clock -min 50 [all_inputs -no_clocks]
set_output_delay -clock core_clock -max [expr 0.4 * $clk_period] [all_outputs]
set_output_delay -clock core_clock -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# RESET
# The reset reaches every control flop before it is buffered, so its paths are
# not timed until the reset tree exists after placement. This also leaves out
# its paths through the gates of the valid, ready, ack and request outputs.
set_false_path -from [get_ports rst_i]
