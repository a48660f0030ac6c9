# 400 MHz core clock, ASAP7 time unit is 1 ps
set period 2500
create_clock -name core_clock -period $period [get_ports clk]

# Port budgets
# The logic outside takes up to 30 % of the period before an input and after an output. For hold
# we count on at least 50 ps of logic before an input and give the receiver 20 ps after an output.
set outside_max [expr { 0.3 * $period }]
set input_min 50
set output_hold 20
set inputs [all_inputs -no_clocks]
set_input_delay -max $outside_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $outside_max -clock core_clock [all_outputs]
set_output_delay -min [expr { -$output_hold }] -clock core_clock [all_outputs]
