# Layout summary of one unit (make pnr), run by the OpenROAD flow at the end of its final report
# (POST_FINAL_REPORT_TCL, syn/config.mk) on the routed design with the flow's parasitics. Writes
# wk_pnr_final.rpt into the reports folder, which syn/wk_pnr_report.py reads:
#   cells <logic cells> area <um^2> core_area <um^2> utilization <fraction> macros <n>
#   nets <signal nets with two or more pins> routed <n> unrouted <n>
#   <setup|hold> <corner> <worst slack ps> <violating endpoints>
#   ports_without_min <n>   (syn/wk_port_min.tcl; the ports are listed in wk_port_min.rpt)
# The worst slack of each check at each corner of CORNERS, over every path group (the flow's
# metrics give the worst over all corners only). "none" where no path is constrained.
set f [open $::env(REPORTS_DIR)/wk_pnr_final.rpt w]

set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  # Physical-only cells (taps, fill, decap, well ties) are not logic.
  if {[string match "CORE_*" $type] && $type ne "CORE"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set area [expr {$area / double($dbu * $dbu)}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / double($dbu * $dbu)}]
puts $f [format "cells %d area %.2f core_area %.2f utilization %.4f macros %d" $cells $area \
  $core_area [expr {$area / $core_area}] $macros]

# Routed nets: every signal net with two or more pins (instance pins and block pins) must have
# detailed-routing wires.
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK" && \
      [$net getSigType] ne "RESET"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $f "nets $nets routed $routed unrouted [expr {$nets - $routed}]"

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -endpoint_path_count 1]
    set worst ""
    foreach pe $paths {
      set s [sta::time_sta_ui [$pe slack]]
      if {$worst eq "" || $s < $worst} {
        set worst $s
      }
    }
    set failing [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    if {$worst eq ""} {
      puts $f "$check $corner none 0"
    } else {
      puts $f [format "%s %s %.1f %d" $check $corner $worst [llength $failing]]
    }
  }
}

# Every port with a minimum delay beside its maximum, as the SDC of the routed design has them.
source $::env(WK_PORT_MIN)
puts $f "ports_without_min [wk_port_min_check $::env(REPORTS_DIR)/wk_port_min.rpt]"
close $f
