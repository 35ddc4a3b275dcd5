# One clock at 333 MHz, ports given a fifth of the period at most
set clk_period 3000
set io_max [expr {$clk_period * 0.2}]
set io_min 0

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
