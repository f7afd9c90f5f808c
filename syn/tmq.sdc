# Tamarack-MMQG constraints

# Times are in ps, the unit of the ASAP7 libraries
set clock_period 1739
set io_max [expr {0.2 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays, one budget for every stream and the AXI4-Lite port
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset input of a unit top carries the output of its block's reset synchronizer,
# so it keeps the port delays above and its release is checked for recovery and removal
# at every flop. A block top adds tmq_block.sdc.
