# times in picoseconds and loads in femtofarads, the units of the kit's libraries

# clock, 425 MHz, the block's clock
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port budgets, as at the block's ports
set user_inputs [get_ports {rst_ni rd_en_i rd_addr_i* wr_en_i wr_addr_i* wr_data_i* test_ack_i lost_clear_i}]
set bus_inputs [get_ports {mtb_*_i*}]
set user_outputs [get_ports {rd_data_o* rd_error_o test_req_o owned_o lost_o}]
set bus_outputs [get_ports {mtb_*_o*}]
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

# The reset fans out to a few dozen registers and gates only, so it is timed from synthesis on like
# the user's other inputs.
set_input_delay -clock clk -max $input_delay_max [concat $user_inputs $bus_inputs]
set_input_delay -clock clk -min $input_delay_min [concat $user_inputs $bus_inputs]
set_output_delay -clock clk -max $output_delay_max [concat $user_outputs $bus_outputs]
set_output_delay -clock clk -min $output_delay_min [concat $user_outputs $bus_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $user_inputs $bus_inputs]
set_load 4 [concat $user_outputs $bus_outputs]
