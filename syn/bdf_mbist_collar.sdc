# Memory BIST collar timing constraints

# Memory domain clock
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]

# Command bus, sel and chain from the block, as the block's constraints give them
set bus_max 9.6
set bus_min -1.5
set bus_inputs [get_ports {sel test_en cmd_op[*] cmd_addr[*] cmd_data cmd_background[*] cmd_element[*] cmd_pass cmd_repair chain_si}]
set_input_delay -clock clk -max $bus_max $bus_inputs
set_input_delay -clock clk -min $bus_min $bus_inputs

# The lockup latch opens at the falling edge, so chain_so leaves half a period for the
# wire and the block's input
set_output_delay -clock clk -max 5.8 [get_ports chain_so]
set_output_delay -clock clk -min 0.0 [get_ports chain_so]

# Memory and CUT logic ports as a fraction of the period
set side_max [expr {0.30 * $clk_period}]
set side_min [expr {0.05 * $clk_period}]
set side_inputs [get_ports {func_ce func_we func_addr[*] func_wdata[*] mem_rdata[*]}]
set side_outputs [get_ports {func_rdata[*] mem_ce mem_we mem_addr[*] mem_wdata[*]}]
set_input_delay -clock clk -max $side_max $side_inputs
set_input_delay -clock clk -min $side_min $side_inputs
set_output_delay -clock clk -max $side_max $side_outputs
set_output_delay -clock clk -min 0.0 $side_outputs

# Repair outputs change only at the end of a pass or at a load
set repair_outputs [get_ports {mem_row_repair_en[*] mem_row_repair_addr[*] mem_col_repair_en[*] mem_col_repair_bit[*]}]
set_output_delay -clock clk -max $side_max $repair_outputs
set_output_delay -clock clk -min 0.0 $repair_outputs

# The cold reset is asynchronous and released with the clocks stopped
set_false_path -from [get_ports rst_n]
