# Persist-ordering controller timing constraints, times in ps

set clock_period 1739
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Port budgets
# The L2, the interconnect port and the APB master launch and capture in flops
# on this clock, so we give the outside a fifth of the period at each port, as
# for the TLB. The minimum input delay stands for a clock-to-output with no
# logic.
set input_delay_max [expr {0.20 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clk -max $input_delay_max $data_inputs
set_input_delay -clock core_clk -min $input_delay_min $data_inputs
set_output_delay -clock core_clk -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]
