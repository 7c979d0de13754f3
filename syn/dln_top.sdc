# 64 MHz, one clock
create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# ports: separate minimum and maximum delays; the reset is untimed before placement
set data_inputs [get_ports {in_valid in_i[*] in_q[*] m_axis_tready paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set_input_delay -max 5.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 5.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
