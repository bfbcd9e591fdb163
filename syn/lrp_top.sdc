# One clock of 333.33 MHz; times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000
set input_max 900
set input_min 100
set output_max 900
# A unit's output feeds another unit's input, which assumes no change before 100 ps after the
# edge, so the output must hold its value that long.
set output_min -100

create_clock -name clk -period $clock_period [get_ports clk_i]
# Setup keeps 100 ps for jitter and the tree before it is built. Hold compares one edge with
# itself, so it keeps only a small margin over the skew that the built tree reports.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Synthesis answers current_design with an object and the router with the name.
set design [current_design]
if {![regexp {^\w+$} $design]} {
  set design [get_name $design]
}

# The block's reset is synchronized inside, so its input is a false path to the synchronizer. A unit
# laid out by itself takes its reset from that synchronizer, and the reset is timed there.
if {$design eq "lrp_top"} {
  set_false_path -from [get_ports rst_ni]
}

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
