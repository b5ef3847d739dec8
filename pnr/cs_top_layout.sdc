# cs_top_layout constraints for the layout, in the ASAP7 kit's units (ps, fF)

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500

# Port budgets, as in synthesis
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0
set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Every input but the clock, the reset included
set inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $inputs
set_load $port_load [all_outputs]
