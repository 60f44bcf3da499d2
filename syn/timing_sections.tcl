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
