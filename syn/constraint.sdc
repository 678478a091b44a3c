set clk_period 2220
set io_max [expr $clk_period * 0.3]
set io_min 20
# A unit input is launched by a register of the parent behind the same clock tree, so its minimum
# delay adds that register's clock latency, about the 100 ps insertion delay of the routed units.
set in_min [expr 100 + $io_min]

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $in_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
