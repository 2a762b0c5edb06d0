# 360 MHz sample clock; APB and both AXI4-Stream ports run on it
set clk_period 2778
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name i_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

set_input_delay -max $io_max -clock i_clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock i_clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock i_clk [all_outputs]
set_output_delay -min $io_min -clock i_clk [all_outputs]
