# Timing of the synthesized netlist

foreach name {RESULTS_DIR TIMING_DIR SDC_FILE CORNERS SLOW_LIB_FILES FAST_LIB_FILES TECH_LEF SC_LEF} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    puts "synth_timing: $name is not set"
    exit 1
  }
}
set timing_dir $::env(TIMING_DIR)
file mkdir $timing_dir
source [file join [file dirname [file normalize [info script]]] timing_sections.tcl]

# Read both corners
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}

# Read the synthesized design
# Time it against the constraints of the repository rather than the flow's copy, so
# that a changed SDC can be timed on the same netlist.
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Propagate clk and the CUT domain clocks
# The CUT clocks then carry the delay through their clock gates into the CUT port
# checks. Before placement clk is one wire from an ideal port, so its registers still
# see no latency. tck stays ideal, because a single unbuffered inverter drives all its
# falling-edge registers and would add over 4 ns that the clock tree removes.
set cut_clocks [get_clocks -quiet cut_clk_*]
if { [llength $cut_clocks] == 0 } {
  puts "synth_timing: no cut_clk clock in $::env(SDC_FILE)"
  exit 1
}
set_propagated_clock [concat [get_clocks clk] $cut_clocks]

# Count cells and area
proc is_buffer_master { name } {
  global buffer_masters
  if { ![info exists buffer_masters($name)] } {
    set lib_cells [get_lib_cells -quiet */$name]
    set buffer_masters($name) \
      [expr { [llength $lib_cells] > 0 && [get_property [lindex $lib_cells 0] is_buffer] }]
  }
  return $buffer_masters($name)
}

proc count_cells { } {
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set counts [dict create standard 0 buffer 0 macro 0 standard_area 0.0 macro_area 0.0]
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
    if { [$master isBlock] } {
      dict incr counts macro
      dict set counts macro_area [expr { [dict get $counts macro_area] + $area }]
      continue
    }
    dict incr counts standard
    dict set counts standard_area [expr { [dict get $counts standard_area] + $area }]
    if { [is_buffer_master [$master getName]] } {
      dict incr counts buffer
    }
  }
  return $counts
}

set summary [open $timing_dir/summary.txt w]
set counts [count_cells]
puts $summary "SECTION cells"
foreach key {standard buffer macro} {
  puts $summary "$key [dict get $counts $key]"
}
puts $summary "SECTION area"
puts $summary [format "standard %.1f" [dict get $counts standard_area]]
puts $summary [format "macro %.1f" [dict get $counts macro_area]]
puts "synth_timing: [dict get $counts standard] standard cells, [dict get $counts macro] macros"

# Buffer the high-fanout nets as placement would. Unbuffered, the reset synchronizer
# alone drives every flop and its slew swamps every path it reaches.
repair_design -pre_placement
set repaired [count_cells]
puts $summary "SECTION repair"
puts $summary "buffers_added [expr { [dict get $repaired buffer] - [dict get $counts buffer] }]"

# Skip recovery and removal, because the reset tree is not yet built
set sta_recovery_removal_checks_enabled 0

# Count the cells between start and end of a path
proc path_depth { path_end } {
  set points [get_property $path_end points]
  set ends {}
  foreach point [list [lindex $points 0] [lindex $points end]] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] } {
      lappend ends [get_full_name [get_cells -of_objects $pin]]
    }
  }
  set instances {}
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      continue
    }
    set instance [get_full_name [get_cells -of_objects $pin]]
    if { [lsearch -exact $ends $instance] < 0 && [lsearch -exact $instances $instance] < 0 } {
      lappend instances $instance
    }
  }
  return [llength $instances]
}

proc write_path { channel path_end } {
  puts $channel [format "slack %.3f" [get_property $path_end slack]]
  puts $channel "startpoint [get_full_name [get_property $path_end startpoint]]"
  puts $channel "endpoint [get_full_name [get_property $path_end endpoint]]"
  puts $channel "depth [path_depth $path_end]"
}

# Worst path per clock, setup at slow and hold at fast
# The cut_clk group holds the paths captured by every CUT domain clock.
set checks {setup max slow hold min fast}
foreach {check delay corner} $checks {
  foreach clock {clk tck ssn_clk cut_clk} {
    puts "synth_timing: $check, $clock, $corner corner"
    puts $summary "SECTION $check $clock $corner"
    set pattern [expr { $clock eq "cut_clk" ? "cut_clk_*" : $clock }]
    set groups {}
    foreach group_clock [get_clocks -quiet $pattern] {
      lappend groups [get_name $group_clock]
    }
    if { [llength $groups] == 0 } {
      puts $summary "clock missing"
      continue
    }
    set paths [find_timing_paths -path_group $groups -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    set paths [lrange $paths 0 0]
    puts $summary "paths [llength $paths]"
    if { [llength $paths] > 0 } {
      write_path $summary [lindex $paths 0]
      report_checks -path_group $groups -path_delay $delay -corner $corner \
        -fields {fanout capacitance slew} -digits 3 \
        > $timing_dir/${check}_${clock}_${corner}.rpt
    }
  }
}

# Report the stream ports on their own
# bdf_ports comes from bdf_lbist.sdc, which takes a scalar port as well as a bus.
foreach {check delay corner} $checks {
  report_checks -from [bdf_ports ssn_data_in] -path_delay $delay -corner $corner \
    -digits 3 > $timing_dir/${check}_ssn_data_in_${corner}.rpt
  report_checks -to [bdf_ports ssn_data_out] -path_delay $delay -corner $corner \
    -digits 3 > $timing_dir/${check}_ssn_data_out_${corner}.rpt
}

# Find the worst path inside the block, away from the port budgets
puts $summary "SECTION setup_internal clk slow"
set paths [find_timing_paths -from [all_registers -clock clk -edge_triggered] \
  -to [all_registers -clock clk -edge_triggered] \
  -path_delay max -corner slow -group_path_count 1 -sort_by_slack]
puts $summary "paths [llength $paths]"
if { [llength $paths] > 0 } {
  write_path $summary [lindex $paths 0]
}

# List the worst setup endpoints at the slow corner
puts $summary "SECTION setup_paths clk slow"
set paths [find_timing_paths -path_group clk -path_delay max -corner slow \
  -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
puts $summary "paths [llength $paths]"
foreach path_end $paths {
  write_path $summary $path_end
}

# Time the stream crossings
write_crossings $summary slow

# Time the ports of the run of one domain
write_domain_ports $summary

# Time the temperature sensor and supply monitor inputs
write_monitor_ports $summary
puts $summary "SECTION end"
close $summary

check_setup -verbose > $timing_dir/check_setup.rpt
report_tns -digits 3 > $timing_dir/tns.rpt
report_wns -digits 3 >> $timing_dir/tns.rpt
puts "synth_timing: wrote $timing_dir/summary.txt"
