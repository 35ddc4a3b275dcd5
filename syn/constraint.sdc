# One clock at 333 MHz, ports at a fifth of the period
set clk_period 3000
set io_max [expr {$clk_period * 0.2}]
# A unit driven by registers gets their fastest clock-to-output as its minimum input delay
set input_min [expr {[info exists ::env(INPUT_MIN)] ? $::env(INPUT_MIN) : 0}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
