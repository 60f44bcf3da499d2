# Bideford-LBIST timing constraints

# Port lookup
# A bus of one bit (one memory, one test point of a kind, one domain) is a scalar port
# in the netlist, and OpenSTA stops on a bus pattern such as name[*] that meets a scalar
# or no port at all. Ports are therefore taken by their bare name, which returns every
# bit of a bus or the scalar itself, and a name that matches nothing stops the run.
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

# Take bit index of a bus port, or the port itself when it is a scalar and index is 0
proc bdf_port_bit { name index } {
  set found [get_ports -quiet "$name\[$index\]"]
  if { [llength $found] == 0 && $index == 0 } {
    set found [get_ports -quiet $name]
  }
  if { [llength $found] != 1 } {
    error "bdf_port_bit: no single port $name\[$index\]"
  }
  return $found
}

# Clocks
set clk_period 15.625
set tck_period 62.5
set ssn_period 15.625
create_clock -name clk -period $clk_period [bdf_ports clk]
create_clock -name tck -period $tck_period [bdf_ports tck]
create_clock -name ssn_clk -period $ssn_period [bdf_ports ssn_clk]

# Gated domain clocks leave through the clock gates
# Name them by index, because get_ports does not return the bits in order. Their source
# latency follows the combinational path from clk through each gate, and never the
# enable latch, whose transparent phase would otherwise pass clk on as a clock edge.
set domains [llength [bdf_ports cut_clk]]
for {set domain 0} {$domain < $domains} {incr domain} {
  create_generated_clock -name cut_clk_$domain -source [bdf_ports clk] -divide_by 1 \
    -combinational [bdf_port_bit cut_clk $domain]
}

# Clock domain crossings
# Every path between the groups goes through one of these crossings:
# - The bridge request and acknowledge between clk and tck pass two-flop synchronizers,
#   and the request data is held stable while the request is high.
# - Both stream FIFOs pass gray-coded pointers through two-flop synchronizers, and a word
#   is read only after the pointer that covers it has crossed.
# - The FIFO empty request and answer and the node enable cross as levels through
#   two-flop synchronizers.
# - The node fields (receive and transmit enables, packet length, field offset) reach the
#   ssn_clk side unsynchronized. The register file refuses every write to them while the
#   node is enabled, and the node uses its copies of them only after its synchronized
#   enable has risen, at least two ssn_clk cycles after their last change.
# - The overrun, in-step and node-enabled status levels cross to clk through two-flop
#   synchronizers.
# - The ssn_clk reset synchronizer releases from the rst_n port, which is false below.
# tck is asynchronous to every other clock, and its crossings need no timing check.
set_clock_groups -asynchronous -group [get_clocks tck] \
  -group [get_clocks {clk cut_clk_* ssn_clk}]

# Bound the crossings between clk and ssn_clk
# ssn_clk shares its reference with clk in stream mode but comes at any phase, so the
# setup and hold checks between them are false. The bits of a gray pointer must still
# reach their synchronizer within one period of each other, or a sample can see two
# bits change and read a pointer that was never written. Every path between the two
# clocks is therefore held to the period of the faster one, launch clock latency
# excluded, which bounds the skew between the bits. The words, the node fields and the
# levels need less and meet it with margin. OpenSTA takes no -datapath_only, and a false
# path between the clocks would win over any set_max_delay however narrow its -from and
# -to, so the setup checks are replaced by the maximum delay rather than cut.
set crossing_max [expr {min($clk_period, $ssn_period)}]
set_max_delay $crossing_max -ignore_clock_latency -from [get_clocks {clk cut_clk_*}] \
  -to [get_clocks ssn_clk]
set_max_delay $crossing_max -ignore_clock_latency -from [get_clocks ssn_clk] \
  -to [get_clocks {clk cut_clk_*}]
set_false_path -hold -from [get_clocks {clk cut_clk_*}] -to [get_clocks ssn_clk]
set_false_path -hold -from [get_clocks ssn_clk] -to [get_clocks {clk cut_clk_*}]

# Port budgets as a fraction of the clk period
set in_max [expr {0.30 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min [expr {0.0}]

# APB and reset controller
# rst_domains changes only with rst_req, and the reset controller reads it on the rising
# edge of rst_req, so it takes the same budget.
set apb_inputs [bdf_ports {PSEL PENABLE PWRITE PADDR PWDATA PSTRB PPROT}]
set_input_delay -clock clk -max $in_max $apb_inputs
set_input_delay -clock clk -min $in_min $apb_inputs
set_output_delay -clock clk -max $out_max \
  [bdf_ports {PREADY PRDATA PSLVERR irq rst_req rst_domains}]
set_output_delay -clock clk -min $out_min \
  [bdf_ports {PREADY PRDATA PSLVERR irq rst_req rst_domains}]
set_input_delay -clock clk -max $in_max [bdf_ports rst_ack]
set_input_delay -clock clk -min $in_min [bdf_ports rst_ack]

# Tester channels
set_input_delay -clock clk -max $in_max [bdf_ports chan_in]
set_input_delay -clock clk -min $in_min [bdf_ports chan_in]
set_output_delay -clock clk -max $out_max [bdf_ports {chan_out chan_strobe}]
set_output_delay -clock clk -min $out_min [bdf_ports {chan_out chan_strobe}]

# CUT side budget
# Routing and scan cell setup take up to 0.30 of a period, with no credit for the CUT
# clock tree. That tree delays the scan cell clock by up to 0.15 of a period after the
# cut_clk port, and the scan cell holds for 0.05 after it. The scan cells launch cut_so
# 0.05 to 0.30 of a period after the cut_clk port edge, as for the other inputs.
set cut_out_max [expr {0.30 * $clk_period}]
set cut_out_min [expr {-0.20 * $clk_period}]

# CUT scan ports, launched and captured by the domain clocks
# A chain may belong to any domain, so the shared ports are timed against every one.
# cut_se[d] and cut_domain_test[d] reach only the logic and the collars of domain d, so
# each is timed against its own domain clock.
set cut_shared [bdf_ports {cut_si cut_test_mode cut_tp_ctrl_en cut_tp_obs_en}]
for {set domain 0} {$domain < $domains} {incr domain} {
  set cut_clock [get_clocks cut_clk_$domain]
  set cut_own [concat [bdf_port_bit cut_se $domain] [bdf_port_bit cut_domain_test $domain]]
  set_output_delay -clock $cut_clock -max $cut_out_max -add_delay $cut_shared
  set_output_delay -clock $cut_clock -min $cut_out_min -add_delay $cut_shared
  set_output_delay -clock $cut_clock -max $cut_out_max $cut_own
  set_output_delay -clock $cut_clock -min $cut_out_min $cut_own
  set_input_delay -clock $cut_clock -max $in_max -add_delay [bdf_ports cut_so]
  set_input_delay -clock $cut_clock -min $in_min -add_delay [bdf_ports cut_so]
}

# Hold the CUT outputs against the pulse one cycle earlier
# Every CUT output changes only at a clk edge without a pulse of its domains, at least a
# cycle after the last one (cut_si half a shift period after a shift pulse, cut_se after
# the last shift or capture pulse, the test enables while the clocks are stopped), so
# the same-edge hold check would describe a race that cannot occur. cut_domain_test[d]
# rises a cycle after the last mission pulse of domain d and falls at the edge where its
# gate opens, whose first pulse comes a cycle later.
set cut_outputs [bdf_ports {cut_si cut_se cut_test_mode cut_domain_test cut_tp_ctrl_en
  cut_tp_obs_en}]
set_multicycle_path -hold 1 -to $cut_outputs

# Isolation enables
# cut_iso switches the isolation cells in front of domains that keep running, and they
# capture through them at the next clk edge. It is therefore a single-cycle path
# against clk, outside the hold exception above. The block drives it within 6.0 ns, and
# the cells, the wiring and the capturing flop get the rest of the period.
set iso_out_max 9.6
set iso_out_min 0.0
set_output_delay -clock clk -max $iso_out_max [bdf_ports cut_iso]
set_output_delay -clock clk -min $iso_out_min [bdf_ports cut_iso]

# Memory BIST bus and result chain
# The bus carries a new operation every cycle and the collars take it one period after the
# block drives it, so these ports are single-cycle paths and stay outside the hold
# exception of the scan ports. The collars and the wiring get the rest of the period, and
# the integrator keeps every memory domain clock within 2.0 ns of clk at the block.
set mbist_out_max 9.6
set mbist_out_min 0.0
set mbist_in_max 13.4
set mbist_in_min 0.5
set mbist_outputs [bdf_ports {mbist_cmd_op mbist_cmd_addr mbist_cmd_data
  mbist_cmd_background mbist_cmd_element mbist_cmd_pass mbist_cmd_repair mbist_mem_sel
  mbist_chain_si}]
set_output_delay -clock clk -max $mbist_out_max $mbist_outputs
set_output_delay -clock clk -min $mbist_out_min $mbist_outputs
set_input_delay -clock clk -max $mbist_in_max [bdf_ports mbist_chain_so]
set_input_delay -clock clk -min $mbist_in_min [bdf_ports mbist_chain_so]

# JTAG, launched and captured on tck
# The instruction register, the SIBs and the segments load on the falling edge of tck,
# as the TDO flops do. Their paths to and from the rising-edge flops get half a tck
# period (31.25 ns), which is ample, so they carry no exception.
set_input_delay -clock tck -max [expr {0.30 * $tck_period}] [bdf_ports {tms tdi}]
set_input_delay -clock tck -min [expr {0.05 * $tck_period}] [bdf_ports {tms tdi}]
set_output_delay -clock tck -max [expr {0.30 * $tck_period}] [bdf_ports {tdo tdo_en}]
set_output_delay -clock tck -min 0.0 [bdf_ports {tdo tdo_en}]

# Streaming scan bus
# A hop between adjacent dies launches at the falling edge of the upstream ssn_clk and
# captures at the next rising edge downstream. The hop budget puts the upstream data at
# this die's port between 5.8 ns and 13.6 ns after its rising edge, inside the port
# window that the specification asks for (valid from 1.0 ns after the edge until 2.0 ns
# before the next one). The port window is the stricter of the two for the block, so
# the inputs are timed against it, and the check below stops if a budget change breaks
# that.
set ssn_skew 2.0
set ssn_fall_to_out_max 3.0
set ssn_fall_to_out_min 0.0
set ssn_wire_max 0.8
set ssn_wire_min 0.0
set ssn_in_setup 2.0
set ssn_in_hold 1.0
set ssn_hop_max [expr {$ssn_period / 2.0 + $ssn_skew + $ssn_fall_to_out_max + $ssn_wire_max}]
set ssn_hop_min [expr {$ssn_period / 2.0 - $ssn_skew + $ssn_fall_to_out_min + $ssn_wire_min}]
set ssn_in_max [expr {$ssn_period - $ssn_in_setup}]
set ssn_in_min $ssn_in_hold
if { $ssn_hop_max > $ssn_in_max || $ssn_hop_min < $ssn_in_min } {
  error "stream hop budget ($ssn_hop_min to $ssn_hop_max ns) leaves the port window\
    ($ssn_in_min to $ssn_in_max ns)"
}
set_input_delay -clock ssn_clk -max $ssn_in_max [bdf_ports ssn_data_in]
set_input_delay -clock ssn_clk -min $ssn_in_min [bdf_ports ssn_data_in]

# Time the outputs against the falling edge that launches them
# The next die needs them at most 3.0 ns after that edge, and they must not change before
# it, which keeps the half period of hold margin of the falling-edge stage.
set ssn_out_max [expr {$ssn_period - $ssn_fall_to_out_max}]
set ssn_out_min [expr {-$ssn_fall_to_out_min}]
set_output_delay -clock ssn_clk -clock_fall -max $ssn_out_max [bdf_ports ssn_data_out]
set_output_delay -clock ssn_clk -clock_fall -min $ssn_out_min [bdf_ports ssn_data_out]

# The last rising-edge pass-through flop drives the falling-edge output flop directly,
# which gives the path half an ssn_clk period (7.8 ns), so it carries no exception. The
# pass-through flops have no reset, so the rst_n false path below does not reach them.

# Temperature sensor and supply monitor
# The code bus is not synchronized. The sensor holds it for at least 4 clk periods after
# changing the toggle, and the block takes it two clk edges after the synchronized change
# and never for the toggle's level at the release of rst_n. Its pins therefore carry no
# input delay and instead get a maximum delay of one period to the capture register,
# clock latency excluded. This bounds the skew between the bits. Their hold is not
# checked, because the code is stable around the capturing edge.
set_max_delay $clk_period -ignore_clock_latency -from [bdf_ports mon_temp_code]

# Asynchronous inputs are synchronized inside the block
# The resets pass reset synchronizers, the toggle and the supply warning two-flop
# synchronizers.
set_false_path -from [bdf_ports {rst_n trst_n mon_temp_toggle mon_vdd_warn}]
