# 64 MHz, one clock
create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# PORTS
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max 5.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 5.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
