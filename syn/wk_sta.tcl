# Pre-placement timing of the synthesized wk_core, run by `make synth` through the OpenROAD
# flow's `run` target (its environment gives the libraries, LEFs and result folders).
# Slow corner (WC), ideal clocks, no wires. Setup on data pins only: the reset nets are not yet
# buffered, so recovery and removal checks are left to layout. High-fanout nets get the
# flow's pre-placement buffering first, as the flow's floorplan step would do.
# Writes wk_sta_*.rpt into the reports folder; syn/wk_synth_report.py reads them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set rpt $::env(REPORTS_DIR)
set corner WC
set sta_recovery_removal_checks_enabled 0

# Cell and macro count of the synthesized netlist, before buffering, in all and per unit. The
# netlist is hierarchical and linked flat: a cell's name starts with its unit's instance
# (u_<unit>), followed by "/" where synthesis kept the unit as a module and by "." where it
# flattened it into wk_core; a cell of wk_core's own logic has no separator.
set block [ord::get_db_block]
set cells 0
set macros 0
array set unit_cells {}
array set unit_macros {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  set sep [string first / $name]
  set dot [string first . $name]
  if { $sep < 0 || ($dot >= 0 && $dot < $sep) } {
    set sep $dot
  }
  set unit [expr { $sep < 0 ? "wk_core" : [string range $name 0 [expr { $sep - 1 }]] }]
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_macros($unit) 0
  }
  incr cells
  incr unit_cells($unit)
  if { [[$inst getMaster] isBlock] } {
    incr macros
    incr unit_macros($unit)
  }
}
set f [open $rpt/wk_sta_cells.rpt w]
puts $f "cells $cells"
puts $f "macros $macros"
close $f
set f [open $rpt/wk_sta_units.rpt w]
foreach unit [lsort [array names unit_cells]] {
  puts $f "$unit $unit_cells($unit) $unit_macros($unit)"
}
close $f

repair_design -pre_placement

set f [open $rpt/wk_sta_cells.rpt a]
puts $f "cells_buffered [llength [$block getInsts]]"
close $f

# Per clock, and for the crossings' maximum-delay exceptions (OpenSTA's group "path delay"):
# the worst endpoint, every failing endpoint (their sum is the TNS), and the start and end
# point of each failing endpoint's worst path (for the failing paths by unit).
foreach {name group} {clk_core clk_core clk_axi clk_axi cdc {path delay}} {
  report_checks -path_delay max -scenes $corner -path_group [list $group] -format end \
    -group_path_count 1 > $rpt/wk_sta_${name}_wns.rpt
  report_checks -path_delay max -scenes $corner -path_group [list $group] -format end \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 > $rpt/wk_sta_${name}_tns.rpt
  report_checks -path_delay max -scenes $corner -path_group [list $group] -format summary \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 > $rpt/wk_sta_${name}_fail.rpt
}

# The worst paths of the whole design, one per endpoint, in full (their logic depth is counted
# from the cells on the data path).
report_checks -path_delay max -scenes $corner -group_path_count 100 -endpoint_path_count 1 \
  -sort_by_slack -format full > $rpt/wk_sta_paths.rpt

# Paths between the two clocks: every one must be in the group "path delay" (an exception of
# syn/wk_core.sdc); one in a clock's group is timed as a synchronous path.
report_checks -path_delay max -scenes $corner -from [get_clocks clk_core] \
  -to [get_clocks clk_axi] -format end -group_path_count 1000 > $rpt/wk_sta_cdc.rpt
report_checks -path_delay max -scenes $corner -from [get_clocks clk_axi] \
  -to [get_clocks clk_core] -format end -group_path_count 1000 >> $rpt/wk_sta_cdc.rpt

set f [open $rpt/wk_sta_done.rpt w]
puts $f "wk_sta done"
close $f
