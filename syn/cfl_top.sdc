# Curitiba-FTL block constraints

# Define the 360 MHz clock
create_clock -name i_clk -period 2778 [get_ports i_clk]

# Budget the ports
# The neighbouring blocks run on the same clock and register their ports, so
# each side of a port is given a quarter of the period for logic and wire.
# The negative output minimum is the 20 ps hold time of the receiving flop.
set input_delay_max 700
set input_delay_min 50
set output_delay_max 700
set output_delay_min -20

# Budget the reset
# The reset comes from a reset synchronizer on i_clk in the neighbouring
# logic. Its last register and the neighbour's reset buffers get the same
# quarter period as a data output, and a larger buffer drives the port.
set reset_delay_max 700
set reset_delay_min 50
set reset_port [get_ports i_rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

# Set the input delays
set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs
set_input_delay -clock i_clk -max $reset_delay_max $reset_port
set_input_delay -clock i_clk -min $reset_delay_min $reset_port

# Set the output delays
set_output_delay -clock i_clk -max $output_delay_max $data_outputs
set_output_delay -clock i_clk -min $output_delay_min $data_outputs

# Drive the inputs and load the outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $reset_port
set_load 2.0 $data_outputs
