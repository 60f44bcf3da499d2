# Memory BIST collar timing constraints

# Port lookup
# With one spare row or column, or none, a repair enable is a scalar port in the netlist,
# and OpenSTA stops on a bus pattern such as name[*] that meets one. Ports are taken by
# their bare name, which returns every bit of a bus or the scalar itself, and a name that
# matches nothing stops the run.
proc bdf_ports { names } {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if { [llength $found] == 0 } {
      error "bdf_ports: no port $name"
    }
    set ports [concat $ports $found]
  }
  return $ports
}

# Memory domain clock
set clk_period 15.625
create_clock -name clk -period $clk_period [bdf_ports clk]

# Memory domain clock offset against the block's clk
# The offset goes into the bus and chain port delays, not into clock latency. A source
# latency moves the reference edge of every port delay with it, and a network latency
# gives way to the propagated clock tree after clock tree synthesis, so the layout
# would see the offset in neither case.
set mem_clock_offset 2.0
set block_change_min 0.5

# Command bus, sel, test_en and chain from the block
# The block changes them 0.5 ns after its clk edge at the earliest, which is -1.5 ns
# against a collar clock 2.0 ns late. Hold repair in the layout adds the difference.
set bus_max 9.6
set bus_min [expr {$block_change_min - $mem_clock_offset}]
set bus_inputs [bdf_ports {sel test_en cmd_op cmd_addr cmd_data cmd_background cmd_element cmd_pass
  cmd_repair chain_si}]
set_input_delay -clock clk -max $bus_max $bus_inputs
set_input_delay -clock clk -min $bus_min $bus_inputs

# Check test_en hold one cycle earlier
# It is cut_test_mode, which changes only at a clk edge at which no domain clock
# pulses. Its paths through the test multiplexers to the side ports have 1.3 ns of
# setup budget and could not take the 1.5 ns of hold delay otherwise.
set_multicycle_path -hold 1 -from [bdf_ports test_en]

# Chain output from the lockup latch
# The latch opens at the falling edge, so chain_so leaves half a period for the wire
# and the next input. It must hold 2.5 ns after this collar's edge, because the block
# and the next collar take it as changing 0.5 ns after their own clk at the earliest,
# and this clock may be 2.0 ns early.
set_output_delay -clock clk -max 5.8 [bdf_ports chain_so]
set_output_delay -clock clk -min [expr {-($block_change_min + $mem_clock_offset)}] \
  [bdf_ports chain_so]

# Memory and CUT logic ports as a fraction of the period
# These are on the memory domain clock itself, so they carry no offset.
set side_max [expr {0.30 * $clk_period}]
set side_min [expr {0.05 * $clk_period}]
set side_inputs [bdf_ports {func_ce func_we func_addr func_wdata mem_rdata}]
set side_outputs [bdf_ports {func_rdata mem_ce mem_we mem_addr mem_wdata}]
set_input_delay -clock clk -max $side_max $side_inputs
set_input_delay -clock clk -min $side_min $side_inputs
set_output_delay -clock clk -max $side_max $side_outputs
set_output_delay -clock clk -min 0.0 $side_outputs

# Repair outputs change only at the end of a pass or at a load
set repair_outputs [bdf_ports {mem_row_repair_en mem_row_repair_addr mem_col_repair_en
  mem_col_repair_bit}]
set_output_delay -clock clk -max $side_max $repair_outputs
set_output_delay -clock clk -min 0.0 $repair_outputs

# The cold reset is asynchronous and released with the clocks stopped
set_false_path -from [bdf_ports rst_n]
