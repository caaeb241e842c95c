# Check of the port delays in force (syn/wk_core.sdc and syn/wk_unit_budget.tcl), sourced by the
# timing scripts (syn/wk_sta.tcl, syn/wk_unit_sta.tcl, syn/wk_pnr_final.tcl). Every input but a
# clock and every output but a gated clock of the power controller (clk_*_o, clocks with no
# output delay) must have, against each clock it is timed with, a maximum delay (setup) and a
# minimum delay (hold) that differ: a delay set without -min serves as both, and then no hold
# check at the port can fail (an input arriving no earlier than its setup budget). The delays are
# read back from the constraints as OpenSTA writes them (write_sdc: one line per port, clock and
# -min or -max, or one line for both).
# wk_port_min_problems <sdc file to write> returns one line per port that fails, empty if none.
proc wk_port_min_problems {sdc_path} {
  write_sdc -no_timestamp $sdc_path
  set delays [dict create]
  set re {^set_(input|output)_delay (\S+) -clock \[get_clocks \{([^\}]+)\}\](.*)}
  append re { \[get_ports \{([^\}]+)\}\]$}
  set f [open $sdc_path]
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
    foreach kind $kinds {
      dict set delays $port $clock $kind $value
    }
  }
  close $f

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
    dict for {clock d} [dict get $delays $name] {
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
  set problems [wk_port_min_problems [file rootname $rpt].sdc]
  set f [open $rpt w]
  puts $f "ports_without_min [llength $problems]"
  foreach line $problems {
    puts $f $line
  }
  close $f
  return [llength $problems]
}
