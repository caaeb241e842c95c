# Elaboration check: Yosys reads the whole design of one configuration and fails on any latch
# other than the one in wk_clock_gate, any combinational loop, and any undriven or multiply
# driven net. Run from the repository root as
#   ELAB_FLIST=rtl/wk_edge.f ELAB_TOP=wk_core ELAB_OUT=<dir> yosys -c lint/elab.tcl
# Each check writes its report to ELAB_OUT; a report that is missing or cannot be parsed fails.
yosys -import

set flist $::env(ELAB_FLIST)
set top $::env(ELAB_TOP)
set out $::env(ELAB_OUT)
file mkdir $out

# Read a report written by tee and return the first match of a pattern, or fail.
proc report_match {file pattern what} {
  set fh [open $file r]
  set text [read $fh]
  close $fh
  if {![regexp -line -- $pattern $text -> value]} {
    error "elab: $what: report $file not understood"
  }
  return $value
}

read_slang -f $flist --top $top --keep-hierarchy
hierarchy -check -top $top
yosys proc

# Latches, before flattening, so that each cell is still in its module (one module per
# instance, named after the source module). wk_clock_gate holds the only intended latch.
set latch_cells {*/t:$*latch* */t:$sr %u */t:$_SR_* %u wk_clock_gate/* %d wk_clock_gate$*/* %d}
tee -q -o $out/latches.txt select -count {*}$latch_cells
set latches [report_match $out/latches.txt {^(\d+) objects\.$} "latch count"]
if {$latches != 0} {
  tee -o $out/latches.txt select -list {*}$latch_cells
  error "elab: $latches latch cells outside wk_clock_gate (listed in $out/latches.txt)"
}

# Undriven variables: the frontend drives them from constant X through a $buf cell (or a plain
# connection), which check does not report. Deliberate X in procedural code becomes a multiplexer
# input instead and is not matched.
tee -q -o $out/design.il dump
set fh [open $out/design.il r]
set undriven {}
set module ""
set cell ""
set x_input 0
while {[gets $fh line] >= 0} {
  if {[regexp {^module (\S+)} $line -> module]} { continue }
  if {[regexp {^  connect (\S+) .*'[xX]} $line -> wire]} { lappend undriven "$module $wire" }
  if {[regexp {^  cell (\S+) } $line -> cell]} { set x_input 0 }
  if {$cell eq "\$buf" && [regexp {^    connect \\A .*'[xX]} $line]} { set x_input 1 }
  if {$x_input && [regexp {^    connect \\Y (.*)$} $line -> wire]} {
    lappend undriven "$module $wire"
    set x_input 0
  }
}
close $fh
if {[llength $undriven] != 0} {
  error "elab: undriven (constant X) signals: [join $undriven {, }]"
}

flatten

# Combinational loops (flip-flops and latches break a loop, so each found is combinational).
tee -q -o $out/scc.txt scc
set loops [report_match $out/scc.txt {^Found (\d+) SCCs\.$} "loop count"]
if {$loops != 0} {
  error "elab: $loops combinational loops (see $out/scc.txt)"
}

# Undriven and multiply driven nets, and loops once more.
tee -q -o $out/check.txt check
set problems [report_match $out/check.txt {^Found and reported (\d+) problems\.$} "check"]
if {$problems != 0} {
  error "elab: check found $problems problems (see $out/check.txt)"
}
check -assert

puts "elab: $top from $flist: no latch outside wk_clock_gate, no loop, no undriven or\
      multiply driven net"
