# Minimum delays of the ports (hold), applied by syn/wk_core.sdc after every maximum delay, and
# the check that every port has one, run by the timing scripts (syn/wk_sta.tcl,
# syn/wk_unit_sta.tcl, syn/wk_pnr_final.tcl). Times in picoseconds.
#
# The neighbour's fastest path: an input may change 25 ps after its clock edge, the clock-to-Q
# of the platform's fastest flop at the fast corner (DFFHQNx1_ASAP7_75t_R, RVT FF library:
# 29.7 ps with a 10 ps clock slew into one gate input, rounded down) over a wire taken as zero,
# with no gate after the flop. An output must hold until 20 ps after the edge: the largest hold
# time of the platform's flops at either corner (DFFASRHQNx1_ASAP7_75t_R, RVT SS library:
# 16.2 ps, rounded up) behind a wire taken as zero. The edge is the clock's arrival at a
# register of the top in the same clock (-reference_pin; the first edge-triggered register
# that OpenSTA lists): the neighbour's register is a leaf of the same clock tree, so after
# clock-tree synthesis the check sees the top's own clock skew, not its whole insertion delay
# (with ideal clocks, before it, the edge is the clock's). The reference also applies to the
# port's maximum delay, OpenSTA keeping one per port and clock.

# The port delays in force, read back as OpenSTA writes them (write_sdc: one line per port,
# clock and -min or -max, or one line for both): dict port -> {dir <in|out> clocks {clock ->
# {min <ps> max <ps>}}}.
proc wk_port_delays_in_force {} {
  close [file tempfile path]
  write_sdc -no_timestamp $path
  set delays [dict create]
  set re {^set_(input|output)_delay (\S+) -clock \[get_clocks \{([^\}]+)\}\](.*)}
  append re { \[get_ports \{([^\}]+)\}\]$}
  set f [open $path]
  while {[gets $f line] >= 0} {
    if {![regexp $re $line -> dir value clock opts port]} {
      continue
    }
    set kinds {min max}
    if {[string match "* -min*" $opts]} {
      set kinds min
    } elseif {[string match "* -max*" $opts]} {
      set kinds max
    }
    dict set delays $port dir $dir
    foreach kind $kinds {
      dict set delays $port clocks $clock $kind $value
    }
  }
  close $f
  file delete $path
  return $delays
}

# The minimum delay of every port that has a maximum delay, against each of its clocks.
proc wk_port_min_delays {{min_in 25} {min_out -20}} {
  set groups [dict create]
  dict for {port d} [wk_port_delays_in_force] {
    foreach clock [dict keys [dict get $d clocks]] {
      dict lappend groups [list [dict get $d dir] $clock] $port
    }
  }
  dict for {key ports} $groups {
    lassign $key dir clock
    set ref {}
    set regs [all_registers -clock [get_clocks $clock] -edge_triggered -clock_pins]
    if {[llength $regs] > 0} {
      set ref [list -reference_pin [lindex $regs 0]]
    }
    if {$dir eq "input"} {
      set_input_delay -min $min_in -clock $clock {*}$ref [get_ports $ports]
    } else {
      set_output_delay -min $min_out -clock $clock {*}$ref [get_ports $ports]
    }
  }
}

# The check: every input but a clock and every output but a gated clock of the power controller
# (clk_*_o, clocks with no output delay) must have, against each clock it is timed with, a
# maximum delay (setup) and a minimum delay (hold) below it. A delay set without -min serves as
# both, and then no hold check at the port can fail (an input arriving no earlier than its setup
# budget). Returns one line per port that fails, empty if none.
proc wk_port_min_problems {} {
  set delays [wk_port_delays_in_force]
  set ports [all_inputs -no_clocks]
  foreach p [all_outputs] {
    if {![string match clk_*_o [get_full_name $p]]} {
      lappend ports $p
    }
  }
  set problems {}
  foreach p $ports {
    set name [get_full_name $p]
    if {![dict exists $delays $name]} {
      lappend problems "$name: no port delay"
      continue
    }
    dict for {clock d} [dict get $delays $name clocks] {
      if {![dict exists $d min] || ![dict exists $d max]} {
        lappend problems "$name: $clock: a minimum or maximum delay is missing"
      } elseif {[dict get $d min] >= [dict get $d max]} {
        lappend problems "$name: $clock: minimum [dict get $d min] not below maximum\
          [dict get $d max]"
      }
    }
  }
  return $problems
}

# wk_port_min_check <report file>: writes the count and the failing ports into the report and
# returns the count.
proc wk_port_min_check {rpt} {
  set problems [wk_port_min_problems]
  set f [open $rpt w]
  puts $f "ports_without_min [llength $problems]"
  foreach line $problems {
    puts $f $line
  }
  close $f
  return [llength $problems]
}
