# Timing of the synthesized collar

foreach name {RESULTS_DIR TIMING_DIR SDC_FILE CORNERS SLOW_LIB_FILES FAST_LIB_FILES} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    puts "collar_timing: $name is not set"
    exit 1
  }
}
set timing_dir $::env(TIMING_DIR)
file mkdir $timing_dir

# Read both corners and the synthesized design
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Count cells and area
proc count_cells { } {
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set cells 0
  set area 0.0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    incr cells
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  }
  return [list $cells $area]
}

set summary [open $timing_dir/summary.txt w]
lassign [count_cells] cells area
puts $summary "cells $cells"
puts $summary [format "area %.1f" $area]

# Buffer the high-fanout nets as placement would
repair_design -pre_placement
lassign [count_cells] repaired_cells repaired_area
puts $summary "cells_after_repair $repaired_cells"
set sta_recovery_removal_checks_enabled 0

# Worst setup path at the slow corner and worst hold path at the fast corner
# Hold before the clock tree is for information only, because the bus inputs are checked
# against a memory clock 2.0 ns late and the layout's hold repair adds that delay
# (make pnr-collar checks hold). A missing path fails either check.
set failed 0
foreach {check delay corner} {setup max slow hold min fast} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts $summary "$check $corner no path"
    set failed 1
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  puts $summary [format "%s %s slack %.3f from %s to %s" $check $corner $slack \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  report_checks -path_delay $delay -corner $corner -fields {fanout capacitance slew} \
    -digits 3 > $timing_dir/${check}_${corner}.rpt
  if { $check eq "setup" && $slack < 0.0 } {
    set failed 1
  }
}

# Worst register-to-register setup path, away from the port budgets
set paths [find_timing_paths -from [all_registers -edge_triggered] \
  -to [all_registers -edge_triggered] -path_delay max -corner slow -group_path_count 1 \
  -sort_by_slack]
if { [llength $paths] > 0 } {
  set path [lindex $paths 0]
  puts $summary [format "setup_internal slow slack %.3f from %s to %s" \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  report_checks -from [all_registers -edge_triggered] -to [all_registers -edge_triggered] \
    -path_delay max -corner slow -digits 3 > $timing_dir/setup_internal_slow.rpt
}
close $summary

check_setup -verbose > $timing_dir/check_setup.rpt
puts "collar_timing: wrote $timing_dir/summary.txt"
if { $failed } {
  puts "collar_timing: negative setup slack or no path"
  exit 1
}
