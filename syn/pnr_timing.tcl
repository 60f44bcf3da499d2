# Routed layout summary

foreach name {RESULTS_DIR TIMING_DIR SDC_FILE CORNERS SLOW_LIB_FILES FAST_LIB_FILES FILL_CELLS} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    puts "pnr_timing: $name is not set"
    exit 1
  }
}
set timing_dir $::env(TIMING_DIR)
file mkdir $timing_dir
source [file join [file dirname [file normalize [info script]]] timing_sections.tcl]
foreach name {6_final.odb 6_final.spef} {
  if { ![file exists $::env(RESULTS_DIR)/$name] } {
    puts "pnr_timing: $::env(RESULTS_DIR)/$name is missing"
    exit 1
  }
}

# Read both corners
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}

# Read the finished design with its extracted parasitics
# Time it against the constraints of the repository rather than the flow's copy, and
# write them out as the port check reads them.
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
write_sdc -no_timestamp $timing_dir/constraints.sdc

set summary [open $timing_dir/summary.txt w]

# List the clocks
puts $summary "SECTION clocks"
foreach clock [all_clocks] {
  puts $summary [format "%s %.4f %s" [get_name $clock] [get_property $clock period] \
    [expr { [get_property $clock is_generated] ? "generated" : "primary" }]]
}

# Count cells and area
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set block [ord::get_db_block]
set counts [dict create standard 0 buffer 0 physical 0 macro 0]
set areas [dict create standard 0.0 macro 0.0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    dict incr counts macro
    dict set areas macro [expr { [dict get $areas macro] + $area }]
  } elseif { [lsearch -exact $::env(FILL_CELLS) $name] >= 0 || [$master isFiller] } {
    dict incr counts physical
  } else {
    dict incr counts standard
    dict set areas standard [expr { [dict get $areas standard] + $area }]
    set lib_cells [get_lib_cells -quiet */$name]
    if { [llength $lib_cells] > 0 && [get_property [lindex $lib_cells 0] is_buffer] } {
      dict incr counts buffer
    }
  }
}
set core [$block getCoreArea]
set die [$block getDieArea]
puts $summary "SECTION cells"
foreach key {standard buffer physical macro} {
  puts $summary "$key [dict get $counts $key]"
}
puts $summary "SECTION area"
puts $summary [format "standard %.1f" [dict get $areas standard]]
puts $summary [format "macro %.1f" [dict get $areas macro]]
puts $summary [format "core %.1f %.1f" \
  [expr { double([$core dx]) / $dbu }] [expr { double([$core dy]) / $dbu }]]
puts $summary [format "die %.1f %.1f" \
  [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }]]

# Find signal nets without routing
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
puts $summary "SECTION route"
puts $summary "routed $routed"
puts $summary "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $summary "unrouted_net $name"
}

# Worst path per clock and corner
# The cut_clk group holds the paths captured by every CUT domain clock. The collar has
# clk alone, which PNR_TIMING_CLOCKS selects.
set clock_groups {clk tck ssn_clk cut_clk}
if { [info exists ::env(PNR_TIMING_CLOCKS)] && $::env(PNR_TIMING_CLOCKS) ne "" } {
  set clock_groups $::env(PNR_TIMING_CLOCKS)
}
foreach {check delay} {setup max hold min} {
  foreach corner $::env(CORNERS) {
    foreach clock $clock_groups {
      puts "pnr_timing: $check, $clock, $corner corner"
      puts $summary "SECTION $check $clock $corner"
      set pattern [expr { $clock eq "cut_clk" ? "cut_clk_*" : $clock }]
      set groups {}
      foreach group_clock [get_clocks -quiet $pattern] {
        lappend groups [get_name $group_clock]
      }
      set paths {}
      if { [llength $groups] > 0 } {
        set paths [find_timing_paths -path_group $groups -path_delay $delay -corner $corner \
          -group_path_count 1 -sort_by_slack]
      }
      set paths [lrange $paths 0 0]
      puts $summary "paths [llength $paths]"
      if { [llength $paths] > 0 } {
        set path_end [lindex $paths 0]
        puts $summary [format "slack %.3f" [get_property $path_end slack]]
        puts $summary "startpoint [get_full_name [get_property $path_end startpoint]]"
        puts $summary "endpoint [get_full_name [get_property $path_end endpoint]]"
        report_checks -path_group $groups -path_delay $delay -corner $corner \
          -fields {fanout capacitance slew} -digits 3 \
          > $timing_dir/${check}_${clock}_${corner}.rpt
      }
    }

    # Include every path group, with the recovery and removal checks of the resets
    puts $summary "SECTION $check all $corner"
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    puts $summary "paths [llength $paths]"
    if { [llength $paths] > 0 } {
      set path_end [lindex $paths 0]
      puts $summary [format "slack %.3f" [get_property $path_end slack]]
      puts $summary "startpoint [get_full_name [get_property $path_end startpoint]]"
      puts $summary "endpoint [get_full_name [get_property $path_end endpoint]]"
    }
  }
}

# Time the stream crossings, the ports of the run of one domain and the monitor inputs,
# which the collar lacks
if { [llength [get_clocks -quiet ssn_clk]] > 0 } {
  foreach corner $::env(CORNERS) {
    write_crossings $summary $corner
  }
  write_domain_ports $summary
  write_monitor_ports $summary
}

# Worst paths into the golden RAM macro
set macro_pins {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    foreach pin [get_pins -quiet -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
      lappend macro_pins $pin
    }
  }
}
foreach {check delay corner} {setup max slow hold min fast} {
  puts $summary "SECTION $check macro $corner"
  set paths {}
  if { [llength $macro_pins] > 0 } {
    set paths [find_timing_paths -to $macro_pins -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
  }
  puts $summary "paths [llength $paths]"
  if { [llength $paths] > 0 } {
    set path_end [lindex $paths 0]
    puts $summary [format "slack %.3f" [get_property $path_end slack]]
    puts $summary "startpoint [get_full_name [get_property $path_end startpoint]]"
    puts $summary "endpoint [get_full_name [get_property $path_end endpoint]]"
  }
}

# Find the timed paths of every signal port
# A port without any path, even unconstrained, is tied off or unused inside.
puts $summary "SECTION ports"
foreach port [get_ports *] {
  set name [get_full_name $port]
  set direction [get_property $port direction]
  if { [lsearch -exact {input output} $direction] < 0 } {
    continue
  }
  if { $direction eq "input" } {
    set any [find_timing_paths -from $port -unconstrained -path_delay max]
  } else {
    set any [find_timing_paths -to $port -unconstrained -path_delay max]
  }
  set fields [list $name $direction arcs [llength $any]]
  foreach delay {min max} {
    if { $direction eq "input" } {
      set paths [find_timing_paths -from $port -path_delay $delay -group_path_count 1]
    } else {
      set paths [find_timing_paths -to $port -path_delay $delay -group_path_count 1]
    }
    if { [llength $paths] == 0 } {
      lappend fields $delay none
    } else {
      lappend fields $delay [format "%.3f" [get_property [lindex $paths 0] slack]]
    }
  }
  puts $summary [join $fields " "]
}
puts $summary "SECTION end"
close $summary

check_setup -verbose > $timing_dir/check_setup.rpt
report_tns -digits 3 > $timing_dir/tns.rpt
report_wns -digits 3 >> $timing_dir/tns.rpt
puts "pnr_timing: wrote $timing_dir/summary.txt"
