# Timing constraints of jr_venc, in picoseconds (ASAP7 library units)
set clock_period 2500
set io_max 750
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clk $data_inputs
set_input_delay -min $io_min -clock core_clk $data_inputs
set_output_delay -max $io_max -clock core_clk [all_outputs]
set_output_delay -min $io_min -clock core_clk [all_outputs]
