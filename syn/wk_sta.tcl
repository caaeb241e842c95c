# Pre-placement timing of the synthesized wk_core, run by `make synth` through the OpenROAD
# flow's `run` target (its environment gives the libraries, LEFs and result folders).
# Slow corner (WC), ideal clocks, no wires, syn/wk_core.sdc (both clocks, delays on every port,
# the crossings' exceptions). Setup on data pins only: the reset nets are not buffered before
# placement, so recovery and removal checks are left to layout.
# WK_STA_BUFFER=1 runs the flow's pre-placement buffering of high-fanout nets first
# (repair_design -pre_placement, as the flow's floorplan step would); WK_STA_BUFFER=0 (the
# default) times the netlist as synthesized: every net keeps its one driver, whose delay is the
# library's for the whole pin load (extrapolated past the tables on the largest nets, so it
# bounds neither way), and the fanout limit WK_STA_FANOUT (default 32) is set on the design so
# that every net above it is reported as a violator. In either mode every net above the limit
# before buffering is named in wk_sta_fanout.rpt with its load count, driver and kind
# (constant, clock, reset or data).
# Writes wk_sta_*.rpt into the reports folder; syn/wk_synth_report.py reads them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set rpt $::env(REPORTS_DIR)

# Every port's minimum delay beside its maximum (syn/wk_port_min.tcl): a port without one
# fails the run before it is timed.
source $::env(WK_PORT_MIN)
if {[wk_port_min_check $rpt/wk_port_min.rpt] > 0} {
  error "wk_sta.tcl: ports without a minimum delay ($rpt/wk_port_min.rpt):\n[exec head -20 \
    $rpt/wk_port_min.rpt]"
}
set corner WC
set sta_recovery_removal_checks_enabled 0
set buffer 0
if {[info exists ::env(WK_STA_BUFFER)] && $::env(WK_STA_BUFFER) ne ""} {
  set buffer $::env(WK_STA_BUFFER)
}
set fanout_limit 32
if {[info exists ::env(WK_STA_FANOUT)] && $::env(WK_STA_FANOUT) ne ""} {
  set fanout_limit $::env(WK_STA_FANOUT)
}
set f [open $rpt/wk_sta_mode.rpt w]
puts $f "buffering [expr {$buffer ? "on" : "off"}]"
puts $f "fanout_limit $fanout_limit"
close $f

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

# Flop arrays: the flops of each register array (a flop's name without the "$_DFF..." suffix
# that synthesis appends and without its trailing indices, "u_rob/u_entries.entry_q[3][45]" ->
# "u_rob/u_entries.entry_q"), with their bit count, for the arrays of more than 4,096 bits: the
# flow's limit for what belongs in a RAM macro.
array set array_bits {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isSequential]} {
    continue
  }
  set name [$inst getName]
  set dollar [string last "\$" $name]
  if {$dollar > 0} {
    set name [string range $name 0 [expr {$dollar - 1}]]
  }
  set base [regsub {(\\?\[[0-9]+\\?\])+$} $name ""]
  if {$base eq $name} {
    continue
  }
  if {![info exists array_bits($base)]} {
    set array_bits($base) 0
  }
  incr array_bits($base)
}
set f [open $rpt/wk_sta_arrays.rpt w]
foreach base [lsort [array names array_bits]] {
  if {$array_bits($base) > 4096} {
    puts $f "$base $array_bits($base)"
  }
}
close $f

# High-fanout nets of the netlist as synthesized (before any buffering): every signal net whose
# loads exceed the limit, with its load count and driver, largest first.
set hfn {}
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set loads [expr {[$net getITermCount] + [$net getBTermCount] - 1}]
  if {$loads > $fanout_limit} {
    set driver "-"
    foreach it [$net getITerms] {
      if {[$it isOutputSignal]} {
        set driver "[[$it getInst] getName]/[[$it getMTerm] getName]"
        break
      }
    }
    if {$driver eq "-"} {
      foreach bt [$net getBTerms] {
        if {[$bt getIoType] eq "INPUT"} {
          set driver [$bt getName]
        }
      }
    }
    # Kind of the net: constant (a tie cell drives it), else from its loads: clock (a clock pin
    # of the library cells, ideal before the clock tree), reset (an asynchronous set or reset
    # pin) or data.
    set kind data
    foreach it [$net getITerms] {
      set mterm [$it getMTerm]
      if {[$it isInputSignal] && [$mterm getSigType] eq "CLOCK"} {
        set kind clock
        break
      }
      if {[$it isInputSignal] && [lsearch -exact {RESETN SETN} [$mterm getName]] >= 0} {
        set kind reset
      }
    }
    # The platform's tie cells (TIEHI, TIELO) are its only cells with an output named H or L.
    if {[string match */H $driver] || [string match */L $driver]} {
      set kind constant
    }
    lappend hfn [list $loads [$net getName] $driver $kind]
  }
}
set f [open $rpt/wk_sta_fanout.rpt w]
puts $f "nets_over_limit [llength $hfn]"
foreach n [lsort -integer -decreasing -index 0 $hfn] {
  puts $f [join $n " "]
}
close $f

if {$buffer} {
  repair_design -pre_placement
} else {
  # The flow's own limits stay as the libraries give them; the fanout limit names the nets
  # that layout must buffer (report_check_types below).
  set_max_fanout $fanout_limit [current_design]
}

set f [open $rpt/wk_sta_cells.rpt a]
puts $f "cells_buffered [llength [$block getInsts]]"
close $f

# Per clock (the core, AXI and JTAG clocks), and for the crossings' maximum-delay exceptions
# (OpenSTA's group "path delay"):
# the worst endpoint, every failing endpoint (their sum is the TNS), and the start and end
# point of each failing endpoint's worst path (for the failing paths by unit).
foreach {name group} {clk_core clk_core clk_axi clk_axi tck tck cdc {path delay}} {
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

# Paths between the core clock and the AXI or JTAG clock: every one must be in the group "path
# delay" (an exception of syn/wk_core.sdc); one in a clock's group is timed as a synchronous
# path. (The SDC cuts the JTAG clock from the AXI clock as asynchronous groups.)
set f [open $rpt/wk_sta_cdc.rpt w]
close $f
foreach {from to} {clk_core clk_axi clk_axi clk_core clk_core tck tck clk_core} {
  report_checks -path_delay max -scenes $corner -from [get_clocks $from] \
    -to [get_clocks $to] -format end -group_path_count 1000 >> $rpt/wk_sta_cdc.rpt
}

# Every endpoint of the crossings' exceptions, with its slack (the group "path delay").
report_checks -path_delay max -scenes $corner -path_group {{path delay}} -format end \
  -group_path_count 1000000 -endpoint_path_count 1 > $rpt/wk_sta_cdc_all.rpt

# Drive limits: slew, capacitance and fanout violators (the fanout limit set above without
# buffering; after buffering, what the buffering left).
report_check_types -scenes $corner -max_slew -max_capacitance -max_fanout -violators \
  -max_count 200 > $rpt/wk_sta_drv.rpt

set f [open $rpt/wk_sta_done.rpt w]
puts $f "wk_sta done"
close $f
