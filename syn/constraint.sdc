# 400 MHz core clock, ASAP7 time unit is 1 ps
create_clock -name core_clock -period 2500 [get_ports clk]
set_input_delay 0 -clock core_clock [all_inputs -no_clocks]
set_output_delay 0 -clock core_clock [all_outputs]

# Resets fan out unbuffered until placement, so they are left out of timing here
foreach reset {rst_n por_n} {
  if { [llength [get_ports -quiet $reset]] > 0 } {
    set_false_path -from [get_ports $reset]
  }
}
