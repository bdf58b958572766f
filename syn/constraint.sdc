# =============================================================================
# constraint.sdc : clock and port delays, ASAP7 picoseconds
# =============================================================================

set clk_name         clk
set clk_port_name    clk_i
set clk_period       1875

# Port budgets assume a register on the far side of every port.
set input_delay_max  375
set input_delay_min  40
set output_delay_max 375
set output_delay_min 0

# =============================================================================
# Clock
# =============================================================================

set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# =============================================================================
# Ports
# =============================================================================

set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock $clk_name $non_clock_inputs
set_input_delay -min $input_delay_min -clock $clk_name $non_clock_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]
