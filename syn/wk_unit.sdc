# Timing constraints of one unit synthesized as its own top (syn/wk_unit.mk), in picoseconds.
# The unit's clock ports (clk*_i: the unit clock and, in wk_rob, the free-running interrupt
# clock, both the core clock in wk_core) run at the core period. Every other input and output
# gets a delay outside the unit: the default WK_UNIT_IO_PS (1,000 ps, 40 % of the period, as
# syn/wk_core.sdc gives the core's ports), then the unit's own budgets of
# syn/wk_unit_budget.tcl for the ports whose neighbour is known to use less or more of the
# cycle. The budgets and their reasons are in doc/synthesis.rst.

set core_period 2500
set clk_ports [get_ports clk*_i]
create_clock -name clk_core -period $core_period $clk_ports

set io_ps 1000
if {[info exists ::env(WK_UNIT_IO_PS)] && $::env(WK_UNIT_IO_PS) ne ""} {
  set io_ps $::env(WK_UNIT_IO_PS)
}
set_input_delay $io_ps -clock clk_core [all_inputs -no_clocks]
set_output_delay $io_ps -clock clk_core [all_outputs]

# Scan mode is not timed at speed (units with a test-mode input).
set test_ports [get_ports -quiet test_en_i]
if {[llength $test_ports] > 0} {
  set_case_analysis 0 $test_ports
}

# Per-unit port budgets, unless the uniform default alone is asked for (WK_UNIT_UNIFORM=1).
if {!([info exists ::env(WK_UNIT_UNIFORM)] && $::env(WK_UNIT_UNIFORM) eq "1")} {
  source $::env(WK_UNIT_BUDGET)
}
