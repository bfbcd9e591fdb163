# One clock of 333.33 MHz; times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000
set input_max 900
set input_min 100
set output_max 900
set output_min 100

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# The reset is synchronized inside, so its input is a false path to the synchronizer.
set_false_path -from [get_ports rst_ni]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
