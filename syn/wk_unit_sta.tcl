# Pre-placement timing of a unit synthesized as its own top (make synth-unit), run through the
# OpenROAD flow's `run` target: as syn/wk_sta.tcl (slow corner, ideal clocks, no wires, setup
# on data pins, the flow's pre-placement buffering), for the unit's one clock. Prints the cell
# count, the worst and total negative slack and the worst paths, one per endpoint, and writes
# them into wk_unit_sta.rpt in the reports folder; with WK_UNIT_PORTS=1 also the port table
# wk_unit_ports.rpt.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The flow writes the SDC out after synthesis with the port delays of that run; the unit's budgets
# are applied again here, so that they take effect without a new synthesis, then the ports'
# minimum delays after them, as the SDC does.
source $::env(WK_PORT_MIN)
if {!([info exists ::env(WK_UNIT_UNIFORM)] && $::env(WK_UNIT_UNIFORM) eq "1")} {
  set core_period 2500
  source $::env(WK_UNIT_BUDGET)
}
wk_port_min_delays

# Every port's minimum delay beside its maximum (syn/wk_port_min.tcl): a port without one
# fails the run before it is timed.
set port_rpt $::env(REPORTS_DIR)/wk_port_min.rpt
if {[wk_port_min_check $port_rpt] > 0} {
  error "wk_unit_sta.tcl: ports without a minimum delay ($port_rpt):\n[exec head -20 $port_rpt]"
}

set corner WC
set sta_recovery_removal_checks_enabled 0
set rpt $::env(REPORTS_DIR)/wk_unit_sta.rpt

set block [ord::get_db_block]
set cells [llength [$block getInsts]]
repair_design -pre_placement

set n_paths 20
if {[info exists ::env(WK_UNIT_PATHS)] && $::env(WK_UNIT_PATHS) ne ""} {
  set n_paths $::env(WK_UNIT_PATHS)
}

set f [open $rpt w]
puts $f "unit $::env(DESIGN_NAME) cells $cells cells_buffered [llength [$block getInsts]]"
close $f
report_wns >> $rpt
report_tns >> $rpt
report_checks -path_delay max -scenes $corner -group_path_count $n_paths -endpoint_path_count 1 \
  -sort_by_slack -format end >> $rpt
report_checks -path_delay max -scenes $corner -group_path_count $n_paths -endpoint_path_count 1 \
  -sort_by_slack -format full -fields {fanout} >> $rpt

# Worst paths by kind, register to register, input to register, register to output and input
# to output, each with its slack and logic depth (cells after the startpoint up to the
# endpoint, buffers included),
# so that a unit's own stage paths are seen beside the port paths that lead the list above.
# A path's data part: its pins from the startpoint (a register output or an input port) on,
# without the clock pins before it.
proc wk_data_pins {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  while {[llength $pins] > 1 && ([string match clk*_i [get_full_name [lindex $pins 0]]] ||
                                 [get_property [lindex $pins 0] is_register_clock])} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}
proc wk_depth {pins} {
  set n 0
  foreach pin [lrange $pins 1 end] {
    if {![$pin is_top_level_port] && [$pin is_driver]} {
      incr n
    }
  }
  return $n
}
set kinds [list \
  reg_to_reg [all_registers -clock_pins] [all_registers -data_pins] \
  in_to_reg [all_inputs -no_clocks] [all_registers -data_pins] \
  reg_to_out [all_registers -clock_pins] [all_outputs] \
  in_to_out [all_inputs -no_clocks] [all_outputs]]
set f [open $rpt a]
puts $f "\nworst paths by kind (slack ps, logic depth in cells, start, end)"
foreach {kind from to} $kinds {
  set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 5 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $f [format "%-10s none" $kind]
  }
  foreach pe $paths {
    set pins [wk_data_pins $pe]
    puts $f [format "%-10s %9.1f %3d  %s -> %s" $kind [sta::time_sta_ui [$pe slack]] \
      [wk_depth $pins] [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]]]
  }
}
close $f

puts [exec cat $rpt]

# Port table (for the budgets of the neighbours), with WK_UNIT_PORTS=1: per input bus the worst
# slack into the unit's registers and into its outputs, per output bus the worst slack from the
# unit's registers and from its inputs, each with the port delays of the SDC.
if {!([info exists ::env(WK_UNIT_PORTS)] && $::env(WK_UNIT_PORTS) eq "1")} {
  exit
}
set buses {}
foreach p [get_ports *] {
  set name [regsub {(\[[0-9]+\])+$} [get_full_name $p] ""]
  if {![string match clk*_i $name]} {
    dict lappend buses $name $p
  }
}
proc wk_slack {args} {
  set paths [find_timing_paths -path_delay max {*}$args -group_path_count 1]
  if {[llength $paths] == 0} {
    return "-"
  }
  return [format %.0f [sta::time_sta_ui [[lindex $paths 0] slack]]]
}
set f [open $::env(REPORTS_DIR)/wk_unit_ports.rpt w]
puts $f [format "%-36s %-3s %10s %10s" port dir "to/from reg" "to/from io"]
set regs_d [all_registers -data_pins]
set regs_c [all_registers -clock_pins]
dict for {b ps} $buses {
  if {[get_property [lindex $ps 0] direction] eq "input"} {
    puts $f [format "%-36s %-3s %10s %10s" $b in [wk_slack -from $ps -to $regs_d] \
      [wk_slack -from $ps -to [all_outputs]]]
  } else {
    puts $f [format "%-36s %-3s %10s %10s" $b out [wk_slack -from $regs_c -to $ps] \
      [wk_slack -from [all_inputs -no_clocks] -to $ps]]
  }
}
close $f
