# Timing summary sections

# First synchronizer flop of each crossing between clk and ssn_clk
set crossings {
  rx_write_pointer u_ssn.u_rx_fifo.u_wr_ptr_sync
  rx_read_pointer u_ssn.u_rx_fifo.u_rd_ptr_sync
  rx_empty_request u_ssn.u_rx_fifo.u_request_sync
  rx_empty_answer u_ssn.u_rx_fifo.u_answer_sync
  tx_write_pointer u_ssn.u_tx_fifo.u_wr_ptr_sync
  tx_read_pointer u_ssn.u_tx_fifo.u_rd_ptr_sync
  tx_empty_request u_ssn.u_tx_fifo.u_request_sync
  tx_empty_answer u_ssn.u_tx_fifo.u_answer_sync
  node_enable u_ssn.u_node.u_enable_sync
  node_status u_ssn.u_link.u_status_sync
}

# Write the worst slack and the arrival spread of every crossing at one corner
# A bit without a constrained path is counted as untimed, so a crossing that lost its
# maximum delay shows up as missing rather than passing.
proc write_crossings { channel corner } {
  global crossings
  puts $channel "SECTION crossings $corner"
  foreach {name instance} $crossings {
    set pins [get_pins -hierarchical -quiet "$instance.sync_meta_q*/D"]
    set timed 0
    set slacks {}
    set arrivals {}
    foreach pin $pins {
      set paths [find_timing_paths -to $pin -path_delay max -corner $corner]
      if { [llength $paths] == 0 } {
        continue
      }
      incr timed
      set path_end [lindex $paths 0]
      lappend slacks [get_property $path_end slack]
      lappend arrivals [get_property [lindex [get_property $path_end points] end] arrival]
    }
    set fields [list $name [llength $pins] $timed]
    if { $timed > 0 } {
      lappend fields [format "%.3f" [tcl::mathfunc::min {*}$slacks]]
      lappend fields [format "%.3f" [tcl::mathfunc::min {*}$arrivals]]
      lappend fields [format "%.3f" [tcl::mathfunc::max {*}$arrivals]]
    }
    puts $channel [join $fields " "]
  }
}

# Write the worst slack of the ports of the run of one domain, per check and corner
# Each line also gives the required time of the worst path, which tells a single-cycle
# path from one under a multicycle exception.
proc write_domain_ports { channel } {
  puts $channel "SECTION domain_ports"
  foreach group {cut_iso cut_domain_test rst_domains} {
    set ports {}
    foreach port [get_ports -quiet "${group}*"] {
      if { [regexp [format {^%s(\[[0-9]+\])?$} $group] [get_full_name $port]] } {
        lappend ports $port
      }
    }
    foreach {check delay} {setup max hold min} {
      foreach corner $::env(CORNERS) {
        set fields [list $group $check $corner [llength $ports]]
        set timed 0
        set worst {}

        # Take the figures at once, because the next search frees the path ends
        foreach port $ports {
          set paths [find_timing_paths -to $port -path_delay $delay -corner $corner]
          if { [llength $paths] == 0 } {
            continue
          }
          incr timed
          set path_end [lindex $paths 0]
          set slack [get_property $path_end slack]
          if { $worst eq "" || $slack < [lindex $worst 0] } {
            set arrival [get_property [lindex [get_property $path_end points] end] arrival]
            set required [expr { $delay eq "max" ? $arrival + $slack : $arrival - $slack }]
            set worst [list $slack $required]
          }
        }
        lappend fields $timed
        if { $worst ne "" } {
          lappend fields [format "%.3f" [lindex $worst 0]] [format "%.3f" [lindex $worst 1]]
        }
        puts $channel [join $fields " "]
      }
    }
  }
}

# Synchronizer of each monitor input, and the unit that captures the code bus
set monitor_syncs {
  mon_temp_toggle u_throttle.u_toggle_sync
  mon_vdd_warn u_throttle.u_warn_sync
}
set monitor_capture u_throttle

# Tell the antenna diodes that the router adds, which load a net but capture nothing
proc on_diode { pin } {
  set cell [get_cells -quiet -of_objects $pin]
  return [expr { [llength [get_pins -quiet -of_objects $cell -filter "direction == output"]] == 0 }]
}

# Follow a net through buffers and inverters to the input pins it ends at, past diodes
proc load_ends { net } {
  set ends {}
  foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
    if { [on_diode $load] } {
      continue
    }
    set cell [get_cells -quiet -of_objects $load]
    set lib_cell [get_lib_cells -quiet -of_objects $cell]
    if { $lib_cell ne "" && ([get_property $lib_cell is_buffer] \
      || [get_property $lib_cell is_inverter]) } {
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        set ends [concat $ends [load_ends [get_nets -quiet -of_objects $output]]]
      }
    } else {
      lappend ends $load
    }
  }
  return $ends
}

# Write the checks of the monitor inputs
# Every code bit must have exactly one endpoint besides antenna diodes, a pin of the
# capturing unit, under the maximum delay. Its worst slack comes with the largest
# required time, which tells the one-period bound from a looser one. The toggle and the
# warning must have no timed path and reach the first flop of their own synchronizer and
# nothing else.
proc write_monitor_ports { channel } {
  global monitor_syncs monitor_capture
  puts $channel "SECTION monitor_ports"
  set code_ports [get_ports -quiet mon_temp_code]
  foreach corner $::env(CORNERS) {
    set timed 0
    set captured 0
    set slacks {}
    set requireds {}
    foreach port $code_ports {
      set paths {}
      foreach path_end [find_timing_paths -from $port -path_delay max -corner $corner \
        -group_path_count 100 -endpoint_path_count 1 -unique_paths_to_endpoint] {
        set endpoint [get_property $path_end endpoint]
        if { [get_property $endpoint is_port] || ![on_diode $endpoint] } {
          lappend paths $path_end
        }
      }
      if { [llength $paths] == 0 } {
        continue
      }
      incr timed
      set inside 0
      foreach path_end $paths {
        set slack [get_property $path_end slack]
        set arrival [get_property [lindex [get_property $path_end points] end] arrival]
        lappend slacks $slack
        lappend requireds [expr { $arrival + $slack }]
        set endpoint [get_property $path_end endpoint]
        if { ![get_property $endpoint is_port] \
          && [string first "$monitor_capture." [get_full_name $endpoint]] == 0 } {
          incr inside
        }
      }
      if { [llength $paths] == 1 && $inside == 1 } {
        incr captured
      }
    }
    set fields [list mon_temp_code $corner [llength $code_ports] $timed $captured]
    if { $timed > 0 } {
      lappend fields [format "%.3f" [tcl::mathfunc::min {*}$slacks]]
      lappend fields [format "%.3f" [tcl::mathfunc::max {*}$requireds]]
    }
    puts $channel [join $fields " "]
  }
  foreach {name instance} $monitor_syncs {
    set ports [get_ports -quiet $name]
    set first [get_pins -hierarchical -quiet "$instance.sync_meta_q*/D"]
    set first_name [expr { [llength $first] == 1 ? [get_full_name $first] : "" }]
    set timed 0
    set synchronized 0
    foreach port $ports {
      foreach delay {max min} {
        if { [llength [find_timing_paths -from $port -path_delay $delay]] > 0 } {
          incr timed
          break
        }
      }

      # Take the net by the port name, because a net cannot be asked of a port
      set ends [load_ends [get_nets -quiet [get_full_name $port]]]
      if { [llength $ends] == 1 && [get_full_name [lindex $ends 0]] eq $first_name } {
        incr synchronized
      }
    }
    puts $channel [join [list $name [llength $ports] $timed $synchronized] " "]
  }
}
