// Configuration of the coverage builds (with --coverage-line): line and branch points are
// placed in the RTL only. The testbench, its agents, the bound checkers and the covergroups
// under dv/ get no line or branch point (their covergroup bins stay), which keeps the cost of
// the instrumentation to the design and the data files to rtl/.
`verilator_config

coverage_off -file "dv/*"
