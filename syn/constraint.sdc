# 360 MHz sample clock of the architecture specification (Clock and reset); APB and both
# AXI4-Stream ports run on it
set clk_period 2778
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name i_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

# Port delays are taken from the clock at one of the unit's own registers, not from the ideal
# edge, because the register on the far side of a port is a neighbour on the same clock tree.
# Once the clock is propagated, a port path starts and ends with the insertion delay of the
# registers behind it, and the 20 ps minimum stands for the neighbour's clock-to-output alone,
# which is less than that of any RVT flip-flop of the platform at the fast corner. The
# neighbour's logic may take 30% of the cycle (833 ps). Before clock tree synthesis the
# reference pin is at the ideal edge. A unit without registers has port-to-port paths only and
# keeps the ideal edge.
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

set_input_delay -max $io_max -clock i_clk {*}$reference [all_inputs -no_clocks]
set_input_delay -min $io_min -clock i_clk {*}$reference [all_inputs -no_clocks]
set_output_delay -max $io_max -clock i_clk {*}$reference [all_outputs]
set_output_delay -min $io_min -clock i_clk {*}$reference [all_outputs]
